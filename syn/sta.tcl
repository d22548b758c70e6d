set corner $::env(CPT_STA_CORNER)
set report $::env(CPT_STA_REPORT)

proc section {title} {
  set handle [open $::report a]
  puts $handle "== $title"
  close $handle
}

foreach lib $::env(CPT_STA_LIBS) {
  read_liberty $lib
}
set top $::env(CPT_STA_TOP)
read_verilog $::env(CPT_STA_NETLIST)
link_design $top

# the reset exception of the whole block goes through this net, so a missing net
# must stop the run
if {$top eq "cpt_top" && [llength [get_pins -quiet -of_objects [get_nets -quiet rst_sync_n]]] < 2} {
  puts "error: net rst_sync_n not found in the netlist"
  exit 1
}
read_sdc $::env(CPT_STA_SDC)

# data pins only before placement. the reset tree is not built yet, so recovery and
# removal at the asynchronous reset pins are left to the layout runs
set sta_recovery_removal_checks_enabled 0

close [open $report w]
section "corner $corner"
section "check_setup"
check_setup -verbose -no_clock -unconstrained_endpoints -loops >> $report

if {$corner eq "wc"} {
  section "worst setup slack"
  report_worst_slack -max -digits 1 >> $report
  section "setup tns"
  report_tns -max -digits 1 >> $report

  # one path per endpoint over every endpoint, split per unit by report.py
  section "setup paths"
  report_checks -path_delay max -group_path_count 10000000 -endpoint_path_count 1 \
    -format summary -no_line_splits >> $report

  section "worst setup path"
  report_checks -path_delay max -format full -fields {fanout capacitance slew} -digits 1 >> $report
} else {
  section "worst hold slack"
  report_worst_slack -min -digits 1 >> $report

  section "worst hold path"
  report_checks -path_delay min -format full -fields {fanout capacitance slew} -digits 1 >> $report
}

section "end"
