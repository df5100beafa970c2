# Engine clock and port timing, in the picoseconds of the ASAP7 libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Half the period on each side of every port
set port_delay [expr {0.5 * $clock_period}]
set_input_delay -max $port_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $port_delay -clock clk [all_outputs]
set_output_delay -min -10 -clock clk [all_outputs]

# The SoC changes an input no sooner than 50 ps after the edge. A unit laid out alone is driven by
# a flop of its neighbour instead, whose output cannot change before that unit's own clock tree
# and clock-to-Q have passed. We count two BUFx4 stages of the smallest unit's tree at the fast
# corner (29.7 ps each at 20 ps slew into 11.5 fF) and the fastest DFFHQNx1 clock-to-Q (32.2 ps),
# which is 92 ps, and take 90 ps. Without this a unit pays for hold buffers at every input that
# the whole block, with one balanced tree, would not need.
set min_input_delay 50
if {[info exists ::env(DESIGN_NAME)] && ![string match tme_top* $::env(DESIGN_NAME)]} {
  set min_input_delay 90
}
set_input_delay -min $min_input_delay -clock clk [all_inputs -no_clocks]

# The SoC asserts rst_ni asynchronously and releases it from its own reset synchronizer on this
# clock. Its net reaches every flop and has no buffer tree before placement, so the release is
# timed by the SoC integration and not here.
set_false_path -from [get_ports rst_ni]
