# Routed nets and the setup and hold slack of the routed unit at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# time once here, so that the timer's notes go to the log and not into the report
report_worst_slack -max

set report_file $::env(REPORTS_DIR)/7_final_checks.rpt
set report_handle [open $report_file w]

# A signal net with two or more pins and no wire is left unrouted
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts $report_handle "unrouted [$net getName]"
  }
}
puts $report_handle "signal nets $signal_nets"
puts $report_handle "unrouted nets $unrouted_nets"
close $report_handle

foreach corner $::env(CORNERS) {
  set report_handle [open $report_file a]
  puts $report_handle "corner $corner setup"
  close $report_handle
  report_check_types -corner $corner -max_delay -format slack_only >> $report_file
  set report_handle [open $report_file a]
  puts $report_handle "corner $corner hold"
  close $report_handle
  report_check_types -corner $corner -min_delay -format slack_only >> $report_file
}
