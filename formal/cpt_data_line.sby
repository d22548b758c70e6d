[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -I . fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cpt_ram_1r1w.v cpt_fifo_ram.v cpt_fifo_sliced.v cpt_data_bank.v cpt_data.v cpt_data_line_formal.sv --top cpt_data_line_formal
hierarchy -top cpt_data_line_formal
proc
flatten
# the head of the pending queue is cut, so every property holds for any head pass, and the
# queue itself (left at its full 192 entries) drops out of the model
cutpoint w:u_dut.data_head_s0 w:u_dut.data_head_valid_s0
opt_clean
prep
memory_map
opt -full
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/sim/fakeregfile_32x46.v
../rtl/sim/fakeregfile_64x64.v
../rtl/sim/fakeregfile_128x64.v
../rtl/common/cpt_ram_1r1w.v
../rtl/common/cpt_fifo_ram.v
../rtl/common/cpt_fifo_sliced.v
../rtl/cpt_data_bank.v
../rtl/cpt_data.v
cpt_data_line_formal.sv
