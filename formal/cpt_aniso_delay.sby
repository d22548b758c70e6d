# cpt_aniso against the cpt_aniso of the revision before cpt_aniso_delay.v was added (cpt_aniso_prior.sh), both fed the
# same inputs from a reset in the first cycle with reset free after it, every output compared in every cycle, bounded at
# 48 cycles: a row is first written again by the 33rd quad after a reset, and its record leaves 9 cycles later. The
# Feline lanes and centre dividers are stubs in both copies, and the delay line is narrowed to eleven of its 1,024 bits
# (see the harness). any_start lets every flop and RAM row start free in each copy and compares the record while it is
# valid. zero_start starts both copies from all zero and compares the record in every cycle. cover reaches a record read
# from a row written again after the pointer wrapped
[tasks]
any_start bmc free_start
zero_start bmc
cover free_start

[options]
bmc: mode bmc
cover: mode cover
depth 48

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
!sh cpt_aniso_prior.sh
free_start: read_slang -I . --top cpt_aniso_delay_formal cpt_aniso_prior.v cpt_aniso.v cpt_aniso_delay.v cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cpt_aniso_log2.v cpt_aniso_rcp.v cpt_aniso_two_over.v cpt_aniso_inv.v cpt_aniso_log_two_over.v cpt_aniso_delay_formal.sv
zero_start: read_slang -I . -D ZERO_START --top cpt_aniso_delay_formal cpt_aniso_prior.v cpt_aniso.v cpt_aniso_delay.v cpt_ram_1r1w.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v cpt_aniso_log2.v cpt_aniso_rcp.v cpt_aniso_two_over.v cpt_aniso_inv.v cpt_aniso_log_two_over.v cpt_aniso_delay_formal.sv
prep -top cpt_aniso_delay_formal
flatten
memory_map
opt -full
techmap t:$shiftx
opt -fast
zero_start: setundef -zero -init
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/sim/fakeregfile_32x46.v
../rtl/sim/fakeregfile_64x64.v
../rtl/sim/fakeregfile_128x64.v
../rtl/common/cpt_ram_1r1w.v
../rtl/cpt_aniso_log2.v
../rtl/cpt_aniso_rcp.v
../rtl/cpt_aniso_two_over.v
../rtl/cpt_aniso_inv.v
../rtl/cpt_aniso_log_two_over.v
../rtl/cpt_aniso_delay.v
../rtl/cpt_aniso.v
cpt_aniso_prior.sh
cpt_aniso_delay_formal.sv
