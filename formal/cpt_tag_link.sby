[tasks]
alloc
alloc_bmc
alloc_cover

# cpt_tag at full size without the all-held cut point, every tag bank in one model. In alloc the
# line state registers of the tag banks (tags, hit, pend, err, counts, victim pointers) and the fill
# completion are cut points, so the property holds for any line state in every cycle. alloc_bmc
# also holds every line address and stored tag to its lowest two bits (LINK_NARROW). These tasks
# run outside CI (formal/long.txt). The lookup and pend rules are proved per tag bank in
# cpt_tag_hit.sby and cpt_tag_pend.sby
[options]
alloc: mode prove
alloc: depth 1
alloc_bmc: mode bmc
alloc_bmc: depth 8
alloc_cover: mode cover
alloc_cover: depth 10

[engines]
alloc: smtbmc bitwuzla
alloc_bmc: abc bmc3
alloc_cover: smtbmc yices

[script]
alloc: read_slang -I . -DLINK_ALLOC -DLINK_INDUCTION cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
alloc_bmc: read_slang -I . -DLINK_ALLOC -DLINK_NARROW cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
alloc_cover: read_slang -I . -DLINK_ALLOC -DLINK_NARROW cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
hierarchy -top cpt_tag_link_formal
proc
flatten
alloc: cutpoint w:u_dut.tag_cmp_valid w:u_dut.tag_cmp_row w:u_dut.tag_cmp_err
alloc_cover: cutpoint w:u_dut.tag_cmp_valid w:u_dut.tag_cmp_row w:u_dut.tag_cmp_err
alloc_bmc: cutpoint w:u_dut.tag_cmp_valid w:u_dut.tag_cmp_row w:u_dut.tag_cmp_err
alloc: cutpoint w:u_dut.gen_bank*.u_bank.tag_tags_q w:u_dut.gen_bank*.u_bank.tag_cnt_q w:u_dut.gen_bank*.u_bank.tag_hit_q
alloc_cover: cutpoint w:u_dut.gen_bank*.u_bank.tag_tags_q w:u_dut.gen_bank*.u_bank.tag_cnt_q w:u_dut.gen_bank*.u_bank.tag_hit_q
alloc_bmc: cutpoint w:u_dut.gen_bank*.u_bank.tag_tags_q w:u_dut.gen_bank*.u_bank.tag_cnt_q w:u_dut.gen_bank*.u_bank.tag_hit_q
alloc: cutpoint w:u_dut.gen_bank*.u_bank.tag_pend_q w:u_dut.gen_bank*.u_bank.tag_err_q w:u_dut.gen_bank*.u_bank.tag_vptr_q
alloc_cover: cutpoint w:u_dut.gen_bank*.u_bank.tag_pend_q w:u_dut.gen_bank*.u_bank.tag_err_q w:u_dut.gen_bank*.u_bank.tag_vptr_q
alloc_bmc: cutpoint w:u_dut.gen_bank*.u_bank.tag_pend_q w:u_dut.gen_bank*.u_bank.tag_err_q w:u_dut.gen_bank*.u_bank.tag_vptr_q
opt_clean
prep
opt -full
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/cpt_tag_bank.v
../rtl/cpt_tag_fill.v
../rtl/cpt_tag.v
cpt_tag_link_formal.sv
