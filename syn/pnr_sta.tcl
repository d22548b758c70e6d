source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report $::env(CPT_PNR_REPORT)
close [open $report w]
proc put {line} {
  set handle [open $::report a]
  puts $handle $line
  close $handle
}

if {![file exists $::env(RESULTS_DIR)/6_final.spef]} {
  puts "error: no 6_final.spef, the routed design was not extracted"
  exit 1
}
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# instances
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![regexp {^(FILLER|TAPCELL|DECAP)} [$master getName]]} {
    incr cells
  }
}
set micron [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

put "== design"
put "cells $cells"
put "macros $macros"
put "core area $core_area"
put "unrouted nets $unrouted"

foreach corner $::env(CORNERS) {
  put "== corner $corner"
  put "setup [format %.1f [sta::worst_slack -corner $corner -max]]"
  put "hold [format %.1f [sta::worst_slack -corner $corner -min]]"
}

put "== worst setup path WC"
report_checks -path_delay max -scenes WC -format full -digits 1 >> $report
put "== worst hold path BC"
report_checks -path_delay min -scenes BC -format full -digits 1 >> $report
put "== end"
