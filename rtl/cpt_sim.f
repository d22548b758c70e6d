${CPT_ROOT}/rtl/sim/fakeregfile_128x64.v
${CPT_ROOT}/rtl/sim/fakeregfile_64x64.v
${CPT_ROOT}/rtl/sim/fakeregfile_32x46.v
-F ${CPT_ROOT}/rtl/cpt_top.f
