[tasks]
alloc
pend
alloc_bmc
pend_bmc
alloc_cover
pend_cover

# cpt_tag at full size without the all-held cut point. In alloc the line state registers of the
# tag banks (tags, hit, pend, err, counts, victim pointers) and the fill completion are cut points,
# so the property holds for any line state in every cycle. pend keeps the pend bits and the fill
# trackers and cuts only the tags and counts. alloc_bmc also holds every line address and stored
# tag to its lowest two bits (LINK_NARROW). The k-induction tasks did not close and the bounded
# tasks take minutes per cycle, so every task here runs outside CI (formal/long.txt, which gives
# the cycles and times reached). The lookup rule of a pass whose lines all hit is proved per tag
# bank in cpt_tag_hit.sby
[options]
alloc: mode prove
alloc: depth 1
pend: mode prove
pend: depth 1
alloc_bmc: mode bmc
alloc_bmc: depth 8
pend_bmc: mode bmc
pend_bmc: depth 8
alloc_cover: mode cover
alloc_cover: depth 10
pend_cover: mode cover
pend_cover: depth 12

[engines]
alloc: smtbmc bitwuzla
pend: smtbmc yices
alloc_bmc: abc bmc3
pend_bmc: abc bmc3
alloc_cover: smtbmc yices
pend_cover: smtbmc yices

[script]
alloc: read_slang -I . -DLINK_ALLOC -DLINK_INDUCTION cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
pend: read_slang -I . -DLINK_PEND -DLINK_INDUCTION cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
alloc_bmc: read_slang -I . -DLINK_ALLOC -DLINK_NARROW cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
pend_bmc: read_slang -I . -DLINK_PEND cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
alloc_cover: read_slang -I . -DLINK_ALLOC -DLINK_NARROW cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
pend_cover: read_slang -I . -DLINK_PEND cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_link_formal.sv --top cpt_tag_link_formal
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
pend: cutpoint w:u_dut.gen_bank*.u_bank.tag_tags_q w:u_dut.gen_bank*.u_bank.tag_cnt_q
pend_cover: cutpoint w:u_dut.gen_bank*.u_bank.tag_tags_q w:u_dut.gen_bank*.u_bank.tag_cnt_q
pend_bmc: cutpoint w:u_dut.gen_bank*.u_bank.tag_tags_q w:u_dut.gen_bank*.u_bank.tag_cnt_q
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
