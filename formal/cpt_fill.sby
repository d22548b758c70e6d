[tasks]
bmc
rows
cover

[options]
bmc: mode bmc
bmc: depth 14
rows: mode bmc
rows: depth 10
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -I . cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
cover: read_slang -I . cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
rows: read_slang -I . -DFILL_ROWS cpt_apb_regs.v cpt_axi.v cpt_tag_fill.v cpt_fill_formal.sv --top cpt_fill_formal
prep -top cpt_fill_formal
flatten
# tracker line and element class storage take free values, since no property reads them
# and the 96-entry line array stalls the solver
cutpoint w:u_fill.tag_line_q w:u_fill.tag_eclass_q

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/cpt_apb_regs.v
../rtl/cpt_axi.v
../rtl/cpt_tag_fill.v
cpt_fill_formal.sv
