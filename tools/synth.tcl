# Synthesis of one top at the slow corner, with reports for doc/synthesis.rst
# Words: top, file list, constraints, output folder, units to keep as modules (may be empty).
# Libraries, macros, barred cells and threads come from the environment that tools.mk sets.
lassign $argv top file_list sdc_file out_dir keep_units
set start_time [clock seconds]

# sources from the file list
set sources {}
set include_dirs {}
set list_handle [open $file_list]
foreach line [split [read $list_handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    lappend include_dirs [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $list_handle

set_thread_count $::env(SYNTH_THREADS)
read_liberty $::env(SYNTH_LIBS)
read_liberty $::env(SYNTH_MACRO_LIBS)
set_dont_use $::env(SYNTH_DONT_USE)
set_design_rules -same_polarity

set read_options {}
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach macro $::env(SYNTH_MACROS) {
  lappend read_options -blackbox $macro
}
read_rtl -top $top {*}$read_options {*}$sources

# Units stay modules so that each one is counted on its own
if {[llength $keep_units] > 0} {
  set_keep_hierarchy {*}$keep_units
}
link_design $top
read_sdc $sdc_file

synthesize -stages $out_dir/stages
puts "synthesized after [expr {[clock seconds] - $start_time}] s"

# reports
write_netlist $out_dir/netlist.v
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 1 > $out_dir/timing.txt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types -violators > $out_dir/design_rules.txt
write_register_record $out_dir/registers.txt
write_netlist -flat -paths $out_dir/netlist_flat.v
puts "reports after [expr {[clock seconds] - $start_time}] s"
