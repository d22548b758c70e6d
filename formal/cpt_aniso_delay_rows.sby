# cpt_aniso_delay at the size it has in cpt_aniso (32 rows, read 8 cycles after the quad), two bits
# wide, with free write, read and reset inputs. prove shows without a bound that a row read 8
# cycles after its quad arrived returns that quad a cycle later, after any traffic and any reset,
# so a quad's row is never read before or in the cycle of its write
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . --top cpt_aniso_delay_rows_formal cpt_aniso_delay.v cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cpt_aniso_delay_rows_formal.sv
prep -top cpt_aniso_delay_rows_formal
flatten
memory_map
opt -full
# the ram wrapper's row select is out of range before the first read, which the aiger flow refuses
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/sim/fakeregfile_32x46.v
../rtl/sim/fakeregfile_64x64.v
../rtl/sim/fakeregfile_128x64.v
../rtl/common/cpt_ram_1r1w.v
../rtl/cpt_aniso_delay.v
cpt_aniso_delay_rows_formal.sv
