[tasks]
depth4 prove
depth6 prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -sv fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v
read_verilog -sv cpt_ram_1r1w.v cpt_fifo_ram.v
read_verilog -formal -sv cpt_fifo_ram_formal.sv
depth4: chparam -set DEPTH 4 -set WIDTH 3 cpt_fifo_ram_formal
depth6: chparam -set DEPTH 6 -set WIDTH 3 cpt_fifo_ram_formal
cover: chparam -set DEPTH 6 -set WIDTH 3 cpt_fifo_ram_formal
prep -top cpt_fifo_ram_formal
flatten
opt -full
# the ram wrapper's row select is out of range before the first read, which the aiger flow refuses
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/common/cpt_ram_1r1w.v
../rtl/sim/fakeregfile_32x46.v
../rtl/sim/fakeregfile_64x64.v
../rtl/sim/fakeregfile_128x64.v
../rtl/common/cpt_fifo_ram.v
cpt_fifo_ram_formal.sv
