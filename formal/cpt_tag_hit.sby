[tasks]
bank0 prove_set
bank1 prove_set
bank2 prove_set
bank3 prove_set
bank4 prove_set
bank5 prove_set
bank6 prove_set
bank7 prove_set
combine prove_set
need0 prove_set
need1 prove_set
need2 prove_set
need3 prove_set
need4 prove_set
need5 prove_set
need6 prove_set
need7 prove_set
bank0_cover cover_set
need0_cover cover_set
combine_cover cover_set

# the lookup of cpt_tag at full size, split by tag bank. Task bankN keeps tag bank N and gives
# the lookups and line states of the other seven free values. For any line state, the entry of a
# picked lane in bank N is looked up by the owner that the placement rule gives, and when it owns
# a line that hits in a picked way it is held or taken in that cycle, in every lookup cycle and so
# in the first. Task combine cuts every bank and shows that tag_all_held_s1 is this rule over all
# 32 entries and that an all-held pass with a credit free is on pd in the next cycle, so the nine
# tasks give that a pass whose lines all hit is all-held in its first lookup cycle. Task needN
# shows in the same form that the entry of the picked lane is offered for allocation exactly when
# it misses and its set has a victim way. The lookup pass is the head of the input buffer, whose
# order and identity cpt_tag:prove covers. The fill trackers and fill completion are cut points
# in every task, so the rules hold for any allocation and any fill
[options]
prove_set: mode prove
prove_set: depth 1
cover_set: mode cover
cover_set: depth 6

[engines]
prove_set: smtbmc bitwuzla
cover_set: smtbmc yices

[script]
bank0: read_slang -I . --top cpt_tag_hit_formal -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank1: read_slang -I . --top cpt_tag_hit_formal -G TBANK=1 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank2: read_slang -I . --top cpt_tag_hit_formal -G TBANK=2 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank3: read_slang -I . --top cpt_tag_hit_formal -G TBANK=3 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank4: read_slang -I . --top cpt_tag_hit_formal -G TBANK=4 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank5: read_slang -I . --top cpt_tag_hit_formal -G TBANK=5 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank6: read_slang -I . --top cpt_tag_hit_formal -G TBANK=6 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank7: read_slang -I . --top cpt_tag_hit_formal -G TBANK=7 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
bank0_cover: read_slang -I . --top cpt_tag_hit_formal -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need0: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need1: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=1 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need2: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=2 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need3: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=3 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need4: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=4 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need5: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=5 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need6: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=6 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need7: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=7 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
need0_cover: read_slang -I . -DHIT_NEED --top cpt_tag_hit_formal -G TBANK=0 cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
combine: read_slang -I . -DHIT_COMBINE --top cpt_tag_hit_formal cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
combine_cover: read_slang -I . -DHIT_COMBINE --top cpt_tag_hit_formal cpt_tag_bank.v cpt_tag_fill.v cpt_tag.v cpt_tag_hit_formal.sv
hierarchy -top cpt_tag_hit_formal
proc
flatten
cutpoint w:u_dut.tag_trk_free w:u_dut.tag_cmp_valid w:u_dut.tag_cmp_row w:u_dut.tag_cmp_err
bank0: cutpoint w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
bank1: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
bank2: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
bank3: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
bank4: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
bank5: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
bank6: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
bank7: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_*
bank0_cover: cutpoint w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need0: cutpoint w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need1: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need2: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need3: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need4: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need5: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need6: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
need7: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_*
need0_cover: cutpoint w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
combine: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
combine_cover: cutpoint w:*gen_bank?0?.u_bank.lk_* w:*gen_bank?0?.u_bank.line_* w:*gen_bank?1?.u_bank.lk_* w:*gen_bank?1?.u_bank.line_* w:*gen_bank?2?.u_bank.lk_* w:*gen_bank?2?.u_bank.line_* w:*gen_bank?3?.u_bank.lk_* w:*gen_bank?3?.u_bank.line_* w:*gen_bank?4?.u_bank.lk_* w:*gen_bank?4?.u_bank.line_* w:*gen_bank?5?.u_bank.lk_* w:*gen_bank?5?.u_bank.line_* w:*gen_bank?6?.u_bank.lk_* w:*gen_bank?6?.u_bank.line_* w:*gen_bank?7?.u_bank.lk_* w:*gen_bank?7?.u_bank.line_*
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
cpt_tag_hit_formal.sv
