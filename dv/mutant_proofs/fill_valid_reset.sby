# every output of cpt_data with the mutated reset value beside the original, from any common state, in every cycle, with the held fill line of the two copies different only while the head of the pending queue is empty
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top fill_valid_reset cpt_data.v cpt_data_bank.v cpt_fifo_sliced.v cpt_fifo_ram.v cpt_ram_1r1w.v gate_cpt_data.v gate_cpt_data_bank.v gate_cpt_fifo_sliced.v gate_cpt_fifo_ram.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v fill_valid_reset.sv
prep
flatten
# the pending queue and data bank macros read back a free value that the proof top constrains
cutpoint w:*u_ram.rd_data w:*u_column.rd_data
opt_clean

[files]
cpt_defs.vh
cpt_rec.vh
cpt_data.v
cpt_data_bank.v
cpt_fifo_sliced.v
cpt_fifo_ram.v
cpt_ram_1r1w.v
gate_cpt_data.v
gate_cpt_data_bank.v
gate_cpt_fifo_sliced.v
gate_cpt_fifo_ram.v
gate_cpt_ram_1r1w.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
fill_valid_reset.sv
