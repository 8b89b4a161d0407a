# Routed nets and the worst slack of the routed unit at each corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# The synchronized reset reaches the flops' asynchronous pins, so the release of reset is
# timed by their recovery and removal checks. OpenSTA has them on by default, and we set
# the variable so that a change of default cannot drop them without notice.
set ::sta_recovery_removal_checks_enabled 1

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

# worst slack of each corner and check
set checks {setup -max_delay hold -min_delay recovery -recovery removal -removal}
foreach corner $::env(CORNERS) {
  foreach {kind option} $checks {
    set report_handle [open $report_file a]
    puts $report_handle "corner $corner $kind"
    close $report_handle
    report_check_types -corner $corner $option -format slack_only >> $report_file
  }
}

# worst reset paths, for the reader
set paths_file $::env(REPORTS_DIR)/7_reset_paths.rpt
set async_pins [all_registers -async_pins]
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -to $async_pins -format full_clock_expanded \
    >> $paths_file
  report_checks -corner $corner -path_delay min -to $async_pins -format full_clock_expanded \
    >> $paths_file
}
