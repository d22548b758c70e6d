[tasks]
bank0 prove_set
bank1 prove_set
bank2 prove_set
bank3 prove_set
bank4 prove_set
bank5 prove_set
bank6 prove_set
bank7 prove_set
grant prove_set
free prove_set
bank0_cover cover_set
grant_cover cover_set

# pend of a watched line, any line of tag bank N held for the whole trace, at full size. Task
# bankN keeps tag bank N, the fill trackers and the fill completion, and gives the lookups and line
# states of the other seven tag banks free values. The tags and reference counts of tag bank N are
# cut points too, so the result holds for any hit pattern and any count. Task grant cuts every tag
# bank and shows that each cycle allocates in as many offering tag banks as there are fill
# candidates, whatever the tag banks offer, and task free that the candidates number min(4, free
# trackers). The read channel answers every fill read with two beats on its own id, the last
# marked, after its request was taken
[options]
prove_set: mode prove
prove_set: depth 1
cover_set: mode cover
cover_set: depth 12

[engines]
prove_set: smtbmc bitwuzla
cover_set: smtbmc yices

[script]
bank0: read_slang -I . --top cpt_tag_pend_formal -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank1: read_slang -I . --top cpt_tag_pend_formal -G TBANK=1 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank2: read_slang -I . --top cpt_tag_pend_formal -G TBANK=2 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank3: read_slang -I . --top cpt_tag_pend_formal -G TBANK=3 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank4: read_slang -I . --top cpt_tag_pend_formal -G TBANK=4 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank5: read_slang -I . --top cpt_tag_pend_formal -G TBANK=5 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank6: read_slang -I . --top cpt_tag_pend_formal -G TBANK=6 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank7: read_slang -I . --top cpt_tag_pend_formal -G TBANK=7 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
bank0_cover: read_slang -I . --top cpt_tag_pend_formal -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
grant: read_slang -I . -DPEND_GRANT --top cpt_tag_pend_formal cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
free: read_slang -I . -DPEND_GRANT -DPEND_FREE --top cpt_tag_pend_formal cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
grant_cover: read_slang -I . -DPEND_GRANT --top cpt_tag_pend_formal cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_pend_formal.sv
hierarchy -top cpt_tag_pend_formal
proc
flatten
bank0: cutpoint w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?0?.u_bank.tag_tags_q w:*gen_bank?0?.u_bank.tag_cnt_q
bank1: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?1?.u_bank.tag_tags_q w:*gen_bank?1?.u_bank.tag_cnt_q
bank2: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?2?.u_bank.tag_tags_q w:*gen_bank?2?.u_bank.tag_cnt_q
bank3: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?3?.u_bank.tag_tags_q w:*gen_bank?3?.u_bank.tag_cnt_q
bank4: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?4?.u_bank.tag_tags_q w:*gen_bank?4?.u_bank.tag_cnt_q
bank5: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?5?.u_bank.tag_tags_q w:*gen_bank?5?.u_bank.tag_cnt_q
bank6: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?6?.u_bank.tag_tags_q w:*gen_bank?6?.u_bank.tag_cnt_q
bank7: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.tag_tags_q w:*gen_bank?7?.u_bank.tag_cnt_q
bank0_cover: cutpoint w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_* w:*gen_bank?0?.u_bank.tag_tags_q w:*gen_bank?0?.u_bank.tag_cnt_q
grant: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
free: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
grant_cover: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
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
cpt_tag_pend_formal.sv
