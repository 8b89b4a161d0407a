# Murray-MFB timing constraints, in picoseconds

set clock_period 2604
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks clk]
# A hold check launches and captures on the same edge, so jitter drops out of it and
# only a skew margin is kept.
set_clock_uncertainty -hold 10 [get_clocks clk]

# Bus and stream ports
# The neighbours of the block are registered, so each side gets a third of the period.
# A neighbour's flop sits behind a clock tree like ours, so an input changes no earlier
# than the tree's insertion delay (about 80 ps in the unit layouts) plus a fast
# clock-to-output delay. We count 100 ps, because an input delay against the ideal edge
# would ask for a hold buffer on every input bit.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period / 3}] -clock clk $data_inputs
set_input_delay -min 100 -clock clk $data_inputs
set_output_delay -max [expr {$clock_period / 3}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# The reset is released through the synchronizer, so its input has no timing path to
# check before the reset tree is built.
set_false_path -from [get_ports rst_n]
