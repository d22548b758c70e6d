yosys -import
set root $::env(CPT_ROOT)

# macros stay black boxes, as in synthesis
read_slang -f $root/rtl/cpt_top.f --top cpt_top \
    --libfile $root/rtl/sim/fakeregfile_128x64.v,$root/rtl/sim/fakeregfile_64x64.v,$root/rtl/sim/fakeregfile_32x46.v,$root/rtl/sim/fakeram7_64x256.v
hierarchy -check -top cpt_top
proc
flatten
opt_clean

# no latch, loop, undriven or multiply driven net
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
log "elab: no latches, loops, undriven or multiply driven nets"
