# the response port of cpt_ret with the mutated reset value beside the original, resp_error compared while resp_valid is high, from any common state, in every cycle
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top ret_error_reset cpt_ret.v cpt_fifo_ram.v cpt_ram_1r1w.v gate_cpt_ret.v gate_cpt_fifo_ram.v gate_cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v ret_error_reset.sv
prep
flatten
# the queue macros read back a free value that the proof top constrains
cutpoint w:*u_ram.rd_data

[files]
cpt_defs.vh
cpt_rec.vh
cpt_ret.v
cpt_fifo_ram.v
cpt_ram_1r1w.v
gate_cpt_ret.v
gate_cpt_fifo_ram.v
gate_cpt_ram_1r1w.v
fakeregfile_32x46.v
fakeregfile_64x64.v
fakeregfile_128x64.v
ret_error_reset.sv
