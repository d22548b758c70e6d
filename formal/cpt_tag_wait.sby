# the wait of a missing pass in cpt_tag at full size, split into tasks that each cut what the
# others prove. Only the lookup and line outputs of a tag bank are cut, never its inputs, because
# after flatten those are nets of cpt_tag and a cut there would free them for every reader.
# victimN: the offer rule of tag bank N for any line state and any head fields, with the other
# banks and the tracker side cut. bufferN: the head fields and one-hot sets of bank N are those of
# the buffer head and its owner rule. grant: the first offering tag banks allocate for any offers
# and any run of offered slots. trackers: the offered slots are that run, for any allocation that
# keeps to grant. bound: a pass is all-held within SETTLE + 8 cycles of its first lookup cycle,
# SETTLE = max(FILL, RELEASE) = 20, under two premises taken as assumptions: from SETTLE on every
# unheld line hits or has a victim, and from FILL on four slots are offered. That the premises
# follow from fills completing within FILL cycles and references released within RELEASE cycles of
# their pass leaving on pd is not proved here, so bound is not a proof of the 28-cycle wait from
# those two figures. bound_cover shows that the bound is reached
[tasks]
victim0
victim1
victim2
victim3
victim4
victim5
victim6
victim7
buffer0
buffer1
buffer2
buffer3
buffer4
buffer5
buffer6
buffer7
grant
trackers
bound
bound_cover

[options]
mode prove
victim0: depth 2
victim1: depth 2
victim2: depth 2
victim3: depth 2
victim4: depth 2
victim5: depth 2
victim6: depth 2
victim7: depth 2
buffer0: depth 1
buffer1: depth 1
buffer2: depth 1
buffer3: depth 1
buffer4: depth 1
buffer5: depth 1
buffer6: depth 1
buffer7: depth 1
grant: depth 2
trackers: depth 1
bound: depth 1
bound_cover: mode cover
bound_cover: depth 34

[engines]
victim0: smtbmc yices
victim1: smtbmc yices
victim2: smtbmc yices
victim3: smtbmc yices
victim4: smtbmc yices
victim5: smtbmc yices
victim6: smtbmc yices
victim7: smtbmc yices
buffer0: smtbmc yices
buffer1: smtbmc yices
buffer2: smtbmc yices
buffer3: smtbmc yices
buffer4: smtbmc yices
buffer5: smtbmc yices
buffer6: smtbmc yices
buffer7: smtbmc yices
grant: smtbmc yices
trackers: smtbmc bitwuzla
bound: abc pdr
bound_cover: smtbmc yices

[script]
victim0: read_slang -I . -DWAIT_VICTIM -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
victim1: read_slang -I . -DWAIT_VICTIM -G TBANK=1 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
victim2: read_slang -I . -DWAIT_VICTIM -G TBANK=2 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
victim3: read_slang -I . -DWAIT_VICTIM -G TBANK=3 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
victim4: read_slang -I . -DWAIT_VICTIM -G TBANK=4 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
victim5: read_slang -I . -DWAIT_VICTIM -G TBANK=5 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
victim6: read_slang -I . -DWAIT_VICTIM -G TBANK=6 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
victim7: read_slang -I . -DWAIT_VICTIM -G TBANK=7 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer0: read_slang -I . -DWAIT_BUFFER -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer1: read_slang -I . -DWAIT_BUFFER -G TBANK=1 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer2: read_slang -I . -DWAIT_BUFFER -G TBANK=2 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer3: read_slang -I . -DWAIT_BUFFER -G TBANK=3 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer4: read_slang -I . -DWAIT_BUFFER -G TBANK=4 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer5: read_slang -I . -DWAIT_BUFFER -G TBANK=5 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer6: read_slang -I . -DWAIT_BUFFER -G TBANK=6 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
buffer7: read_slang -I . -DWAIT_BUFFER -G TBANK=7 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
grant: read_slang -I . -DWAIT_GRANT cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
trackers: read_slang -I . -DWAIT_TRACKERS cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
bound: read_slang -I . -DWAIT_BOUND cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
bound_cover: read_slang -I . -DWAIT_BOUND cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_wait_formal.sv --top cpt_tag_wait_formal
prep
flatten
victim0: cutpoint w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_*
victim0: cutpoint w:*gen_bank?0?.u_bank.tag_tags_q w:*gen_bank?0?.u_bank.tag_hit_q w:*gen_bank?0?.u_bank.tag_pend_q w:*gen_bank?0?.u_bank.tag_cnt_q
victim0: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
victim1: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_*
victim1: cutpoint w:*gen_bank?1?.u_bank.tag_tags_q w:*gen_bank?1?.u_bank.tag_hit_q w:*gen_bank?1?.u_bank.tag_pend_q w:*gen_bank?1?.u_bank.tag_cnt_q
victim1: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
victim2: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_*
victim2: cutpoint w:*gen_bank?2?.u_bank.tag_tags_q w:*gen_bank?2?.u_bank.tag_hit_q w:*gen_bank?2?.u_bank.tag_pend_q w:*gen_bank?2?.u_bank.tag_cnt_q
victim2: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
victim3: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_*
victim3: cutpoint w:*gen_bank?3?.u_bank.tag_tags_q w:*gen_bank?3?.u_bank.tag_hit_q w:*gen_bank?3?.u_bank.tag_pend_q w:*gen_bank?3?.u_bank.tag_cnt_q
victim3: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
victim4: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_*
victim4: cutpoint w:*gen_bank?4?.u_bank.tag_tags_q w:*gen_bank?4?.u_bank.tag_hit_q w:*gen_bank?4?.u_bank.tag_pend_q w:*gen_bank?4?.u_bank.tag_cnt_q
victim4: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
victim5: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_*
victim5: cutpoint w:*gen_bank?5?.u_bank.tag_tags_q w:*gen_bank?5?.u_bank.tag_hit_q w:*gen_bank?5?.u_bank.tag_pend_q w:*gen_bank?5?.u_bank.tag_cnt_q
victim5: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
victim6: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_*
victim6: cutpoint w:*gen_bank?6?.u_bank.tag_tags_q w:*gen_bank?6?.u_bank.tag_hit_q w:*gen_bank?6?.u_bank.tag_pend_q w:*gen_bank?6?.u_bank.tag_cnt_q
victim6: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
victim7: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_*
victim7: cutpoint w:*gen_bank?7?.u_bank.tag_tags_q w:*gen_bank?7?.u_bank.tag_hit_q w:*gen_bank?7?.u_bank.tag_pend_q w:*gen_bank?7?.u_bank.tag_cnt_q
victim7: cutpoint w:u_dut.tag_own_s1 w:u_dut.tag_held_q w:u_dut.tag_addr_s1 w:u_dut.tag_set_s1 w:u_dut.tag_set_oh_s1 w:u_dut.tag_eclass_s1 w:u_dut.tag_trk_free
buffer0: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
buffer1: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
buffer2: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
buffer3: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
buffer4: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
buffer5: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
buffer6: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
buffer7: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
grant: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_need_s1 w:u_dut.tag_trk_free
trackers: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_al_valid_s1
bound: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
bound_cover: cutpoint w:*gen_bank?0?.u_bank.lk_hit* w:*gen_bank?0?.u_bank.lk_vic_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_hit* w:*gen_bank?1?.u_bank.lk_vic_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_hit* w:*gen_bank?2?.u_bank.lk_vic_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_hit* w:*gen_bank?3?.u_bank.lk_vic_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_hit* w:*gen_bank?4?.u_bank.lk_vic_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_hit* w:*gen_bank?5?.u_bank.lk_vic_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_hit* w:*gen_bank?6?.u_bank.lk_vic_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_hit* w:*gen_bank?7?.u_bank.lk_vic_* w:*gen_bank?7?.u_bank.line_* w:u_dut.tag_trk_free
opt_clean
setundef -anyseq

[files]
../rtl/include/cpt_defs.vh
../rtl/include/cpt_rec.vh
../rtl/cpt_tag_bank.v
../rtl/cpt_tag_fill.v
../rtl/cpt_tag.v
cpt_tag_wait_formal.sv
