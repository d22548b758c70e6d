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

# reset network
# the constraints leave the synchronised reset untimed until its tree is built. the tree
# is routed here, so those paths are timed again: through rst_sync_n where the design
# holds the synchroniser, and from rst_n where a unit or part is laid out alone, because
# that port then stands for the synchronised reset. the synchroniser's own flops take the
# raw rst_n, which has no timing relation to the clock, so its false path stays.
set rst_port [get_ports -quiet rst_n]
set rst_sync_net [get_nets -quiet rst_sync_n]
set raw_reset_ends {}
if {[llength $rst_sync_net] > 0 || $::env(DESIGN_NAME) eq "cpt_rst_sync"} {
  if {[llength $rst_sync_net] > 0} {
    unset_path_exceptions -through [get_pins -of_objects $rst_sync_net]
  }
  if {[llength $rst_port] > 0} {
    foreach pin [get_fanout -from $rst_port -endpoints_only -flat] {
      lappend raw_reset_ends [get_full_name $pin]
    }
  }
} elseif {[llength $rst_port] > 0} {
  unset_path_exceptions -from $rst_port
}

# asynchronous pins that are not tied off
set reset_pins {}
set raw_pins 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] in {0 1}} {
    continue
  }
  set name [get_full_name $pin]
  lappend reset_pins $name
  if {$name in $raw_reset_ends} {
    set raw($name) 1
    incr raw_pins
  }
}

# worst slack of some path groups, and the endpoints that have a path in them
proc worst_of {groups corner min_max count} {
  set worst ""
  set ends {}
  foreach path [find_timing_paths -path_group $groups -path_delay $min_max -scenes $corner \
                  -group_path_count $count -endpoint_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    lappend ends [get_full_name [get_property $path endpoint]]
  }
  return [list $worst $ends]
}

proc slack_text {slack} {
  if {$slack eq ""} {
    return none
  }
  return [format %.1f $slack]
}

# recovery and removal form the asynchronous group, and every other constrained group
# holds data checks
set data_groups {}
foreach group [sta::path_group_names] {
  if {$group ni {asynchronous unconstrained}} {
    lappend data_groups $group
  }
}

# a reset pin is timed when it has a recovery and a removal check at every corner
set reset_count [expr {max(1, [llength $reset_pins])}]
foreach corner $::env(CORNERS) {
  lassign [worst_of $data_groups $corner max 1] setup($corner)
  lassign [worst_of $data_groups $corner min 1] hold($corner)
  foreach check {recovery removal} min_max {max min} {
    lassign [worst_of asynchronous $corner $min_max $reset_count] slack ends
    set ${check}($corner) $slack
    foreach pin $ends {
      incr checked($pin)
    }
    if {$slack ne "" && (![info exists worst($check)] || $slack < [lindex $worst($check) 0])} {
      set worst($check) [list $slack $corner]
    }
  }
}
set checks_per_pin [expr {2 * [llength $::env(CORNERS)]}]
set untimed {}
foreach pin $reset_pins {
  if {![info exists raw($pin)] && (![info exists checked($pin)] || $checked($pin) < $checks_per_pin)} {
    lappend untimed $pin
  }
}

put "== design"
put "cells $cells"
put "macros $macros"
put "core area $core_area"
put "unrouted nets $unrouted"

put "== reset pins"
put "pins [llength $reset_pins]"
put "raw reset pins $raw_pins"
put "untimed pins [llength $untimed]"
foreach pin [lrange $untimed 0 9] {
  put "untimed $pin"
}

foreach corner $::env(CORNERS) {
  put "== corner $corner"
  put "setup [slack_text $setup($corner)]"
  put "hold [slack_text $hold($corner)]"
}

put "== recovery"
foreach corner $::env(CORNERS) {
  put "$corner [slack_text $recovery($corner)]"
}
put "== removal"
foreach corner $::env(CORNERS) {
  put "$corner [slack_text $removal($corner)]"
}

put "== worst setup path WC"
report_checks -path_delay max -path_group $data_groups -scenes WC -format full -digits 1 >> $report
put "== worst hold path BC"
report_checks -path_delay min -path_group $data_groups -scenes BC -format full -digits 1 >> $report
foreach check {recovery removal} min_max {max min} {
  if {[info exists worst($check)]} {
    set corner [lindex $worst($check) 1]
    put "== worst $check path $corner"
    report_checks -path_delay $min_max -path_group asynchronous -scenes $corner -format full \
      -digits 1 >> $report
  } else {
    put "== worst $check path"
    put "none"
  }
}
put "== end"
