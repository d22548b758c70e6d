# the outputs of cpt_tag_fill with the mutated reset value beside the original, the write row compared while fw_valid is high and the completion row and error while cmp_valid is high, from any common state, in every cycle
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top fill_row_reset cpt_tag_fill.v gate_cpt_tag_fill.v fill_row_reset.sv
prep

[files]
cpt_defs.vh
cpt_tag_fill.v
gate_cpt_tag_fill.v
fill_row_reset.sv
