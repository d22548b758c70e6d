yosys -import
set root $::env(CPT_ROOT)

# macros stay black boxes, as in synthesis
yosys read_slang -f $root/rtl/cpt_top.f --top cpt_top \
    --libfile $root/rtl/sim/fakeregfile_128x64.v,$root/rtl/sim/fakeregfile_64x64.v,$root/rtl/sim/fakeregfile_32x46.v
yosys hierarchy -check -top cpt_top
yosys proc
yosys flatten
yosys opt_clean

# no latch, loop, undriven or multiply driven net
yosys check -assert -noinit
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr}
yosys log "elab: no latches, loops, undriven or multiply driven nets"
