`verilator_config
// macro models: read ports without ren gating are intentional
lint_off -rule DECLFILENAME -file "*/rtl/sim/*"
// record fields unused by a unit are carried on to later units
lint_off -rule UNUSEDSIGNAL -file "*/rtl/cpt_*.v"
// common wrappers are parameterised for every caller; not every parameter value uses every port bit
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*"
