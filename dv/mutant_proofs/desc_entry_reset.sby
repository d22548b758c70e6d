# every output of cpt_desc with the mutated reset value beside the original, from any common state, in every cycle, with the texture entry of a queue position equal once the look-up has committed it
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top desc_entry_reset cpt_desc.v cpt_desc_cache.v cpt_fifo_sliced.v cpt_fifo_ram.v cpt_ram_1r1w.v gate_cpt_desc.v gate_cpt_desc_cache.v gate_cpt_fifo_sliced.v gate_cpt_fifo_ram.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v desc_entry_reset.sv
prep
memory_map -rom-only
flatten
# the queue and descriptor macros read back a free value that the proof top constrains
cutpoint w:*u_ram.rd_data

[files]
cpt_defs.vh
cpt_rec.vh
cpt_desc.v
cpt_desc_cache.v
cpt_fifo_sliced.v
cpt_fifo_ram.v
cpt_ram_1r1w.v
gate_cpt_desc.v
gate_cpt_desc_cache.v
gate_cpt_fifo_sliced.v
gate_cpt_fifo_ram.v
gate_cpt_ram_1r1w.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
desc_entry_reset.sv
