[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -I . fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cpt_ram_1r1w.v cpt_fifo_ram.v cpt_ret.v cpt_ret_formal.sv --top cpt_ret_formal
prep -top cpt_ret_formal

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/common/cpt_ram_1r1w.v
../rtl/sim/fakeregfile_32x46.v
../rtl/sim/fakeregfile_64x64.v
../rtl/sim/fakeregfile_128x64.v
../rtl/common/cpt_fifo_ram.v
../rtl/cpt_ret.v
cpt_ret_formal.sv
