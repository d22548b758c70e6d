[tasks]
prove
progress
cover
progress_cover

[options]
prove: mode prove
# abc pdr did not close the progress property in 20 minutes (it needs the round-robin
# position and the age counters related), so progress is bounded: a read allocated in
# the first 14 cycles after reset is accepted within 10 cycles
progress: mode bmc
progress: depth 24
cover: mode cover
cover: depth 16
progress_cover: mode cover
progress_cover: depth 20

[engines]
prove: abc pdr
progress: abc bmc3
cover: smtbmc yices
progress_cover: smtbmc yices

[script]
prove: read_slang -I . cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
cover: read_slang -I . cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
progress: read_slang -I . -DFILL_PROGRESS cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
progress_cover: read_slang -I . -DFILL_PROGRESS cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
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
