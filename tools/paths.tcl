# Paths of a flat synthesized netlist, timed as written: port to port, and the worst into each unit
# Words: top, flat netlist, constraints, output folder with the endpoints of tools/synth.tcl
lassign $argv top netlist sdc_file out_dir

read_liberty $::env(SYNTH_LIBS)
read_liberty $::env(SYNTH_MACRO_LIBS)
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc_file

report_checks -path_count 1000 -format end -from [all_inputs] -to [all_outputs] > $out_dir/port_to_port.txt
report_checks -from [all_inputs] -to [all_outputs] >> $out_dir/port_to_port.txt

# Worst endpoint of each unit, from the list of the synthesized design. The flat netlist
# joins the levels of a name with dots.
set worst [dict create]
set endpoint_handle [open $out_dir/endpoints.txt]
foreach line [split [read $endpoint_handle] "\n"] {
  if {[regexp {^Endpoint (\S+), slack} $line -> pin]} {
    set unit $top
    if {[regexp {^(u_[a-z0-9_]+)/.*/} $pin -> instance]} {
      set unit $instance
    }
    if {![dict exists $worst $unit]} {
      dict set worst $unit $pin
    }
  }
}
close $endpoint_handle

set unit_handle [open $out_dir/unit_paths.txt w]
close $unit_handle
dict for {unit pin} $worst {
  set parts [split $pin /]
  if {[llength $parts] > 2} {
    set pin "[join [lrange $parts 0 end-1] .]/[lindex $parts end]"
  }
  report_checks -to $pin >> $out_dir/unit_paths.txt
}
