[tasks]
prove
fair
progress
desc
cover
fair_cover
progress_cover
desc_cover

[options]
prove: mode prove
fair: mode prove
fair: depth 4
# k-induction closes at 12 with the invariants of the harness: the read is accepted
# within 10 cycles of the allocation, so a window of 12 holds every step of a waiting
# tracker. abc pdr did not close the completion bound in 9 minutes
progress: mode prove
progress: depth 12
# with descriptor reads beside the fills the completion bound is checked to a depth only,
# because the induction would need an invariant on the cycles that descriptor reads take.
# arready stays high here: with one-cycle arready stalls a bound of 36 fails, and a bound
# of 40 took 26 minutes to check to 64 cycles
desc: mode bmc
desc: depth 50
cover: mode cover
cover: depth 16
fair_cover: mode cover
fair_cover: depth 16
progress_cover: mode cover
progress_cover: depth 22
desc_cover: mode cover
desc_cover: depth 24

[engines]
prove: abc pdr
fair: smtbmc yices
progress: smtbmc yices
cover: smtbmc yices
fair_cover: smtbmc yices
progress_cover: smtbmc yices
desc: abc bmc3
desc_cover: smtbmc yices

[script]
prove: read_slang -I . cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
cover: read_slang -I . cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
fair: read_slang -I . -DFILL_FAIR cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
fair_cover: read_slang -I . -DFILL_FAIR cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
progress: read_slang -I . -DFILL_PROGRESS cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
progress_cover: read_slang -I . -DFILL_PROGRESS cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
desc: read_slang -I . -DFILL_DESC -DFILL_AGE_W=6 -DFILL_BOUND=22 -DFILL_AR_STALL=0 cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
desc_cover: read_slang -I . -DFILL_DESC -DFILL_AGE_W=6 -DFILL_BOUND=22 -DFILL_AR_STALL=0 cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
prep -top cpt_fill_formal
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/cpt_apb_regs.v
../rtl/cpt_axi.v
../rtl/cpt_tag_fill.v
cpt_fill_formal.sv
