# Murray-MFB timing constraints, in picoseconds

set clock_period 2604
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set setup_uncertainty 50
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
# A hold check launches and captures on the same edge, so jitter drops out of it and
# only a skew margin is kept.
set hold_uncertainty 10
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# Neighbour model
# Across every port sits a unit of the same clock, whose flops are behind a clock tree of
# 80 ps. Its fastest clock-to-output (DFFHQNx1 at the fast corner) is 30 ps and its hold
# 8 ps. Its logic between flop and port ends within a third of the period.
set neighbour_insertion 80
set neighbour_clock_to_output 30
set neighbour_hold 8
set port_budget [expr {$clock_period / 3}]

# An input changes no earlier than the neighbour's tree plus its fast clock-to-output, and
# settles by the port budget.
set input_earliest [expr {$neighbour_insertion + $neighbour_clock_to_output}]
set input_latest $port_budget

# An output feeds the input of the next unit, so it must hold until input_earliest, which
# also covers the hold of a flop behind the neighbour's tree. It must settle by
# input_latest. The timer adds the clock uncertainty to the output delays below.
set output_earliest [expr {max($input_earliest, $neighbour_insertion + $neighbour_hold)}]
set output_latest $input_latest

# Bus and stream ports
# The reset port is one of them. In a unit laid out alone, rst_n comes from the second
# flop of the synchronizer, so its release is timed like data, by the recovery and
# removal checks of the unit's flops.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_latest -clock clk $data_inputs
set_input_delay -min $input_earliest -clock clk $data_inputs
set_output_delay -max [expr {$clock_period - $setup_uncertainty - $output_latest}] -clock clk \
  [all_outputs]
set_output_delay -min [expr {$hold_uncertainty - $output_earliest}] -clock clk [all_outputs]

# Port drive and load
# A neighbour's port is driven by a buffer and loaded by about three gate inputs and a
# short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Timing exceptions
# The synchronizer's flops are found by name, which holds in the hierarchical and the flat
# netlist alike. Only a block's top has them.
set sync_reset_pins {}
foreach pin [all_registers -async_pins] {
  if {[string match u_rst_sync* [get_full_name $pin]]} {
    lappend sync_reset_pins $pin
  }
}
if {[llength $sync_reset_pins] > 0} {
  # At a block's top, rst_n is the raw reset and reaches only the synchronizer's flops,
  # asynchronously to clk. Its release there is not timed, because the second flop absorbs
  # the first one's metastability.
  set_false_path -from [get_ports rst_n] -to $sync_reset_pins
} else {
  # A path straight from an input to an output of a unit laid out alone (a ready that
  # follows the next unit's ready, say) cannot meet both port budgets, which leave it no
  # time. Its setup is timed whole in the block's synthesis, where both ends are flops.
  # Its hold needs no exception, because an input that changes no earlier than
  # input_earliest reaches the output no earlier either.
  set_false_path -setup -from $data_inputs -to [all_outputs]
}
