# Engine clock and port timing, in the picoseconds of the ASAP7 libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# The SoC launches and captures every port on this clock and takes half the period on its side.
# Units laid out alone get the same half on each port, so the output delay of one unit and the
# input delay of its neighbour add up to exactly one period. The SoC's flops need what we drive
# held for 10 ps after the edge.
set port_delay [expr {0.5 * $clock_period}]
set_input_delay -max $port_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $port_delay -clock clk [all_outputs]
set_output_delay -min -10 -clock clk [all_outputs]

# The final-prediction beats from tme_fme to tme_bi split their period 80% to 20% instead. tme_fme
# drives bi_valid_o straight from a flop, while tme_bi passes both lanes' valid_i through two
# gates to ready_o in the same cycle, because a beat is taken only when both lanes offer one.
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
if {$design eq "tme_bi"} {
  set_input_delay -max [expr {0.2 * $clock_period}] -clock clk [get_ports {valid_i[*]}]
} elseif {$design eq "tme_fme"} {
  set_output_delay -max [expr {0.8 * $clock_period}] -clock clk [get_ports bi_valid_o]
}

# The SoC changes an input no sooner than 50 ps after the edge. A unit laid out alone is driven by
# a flop of its neighbour instead, whose output cannot change before that unit's own clock tree
# and clock-to-Q have passed. We count the smallest tree the flow builds for a unit, a BUFx24 root
# and a BUFx10 leaf, at the fast corner (about 20 ps and 22 ps in their tables at the loads seen
# on tme_seq), and the fastest DFFHQNx1 clock-to-Q of 32 ps, which is 74 ps, and take 75 ps.
# Without this a unit pays for hold buffers at every input that the whole block, with one
# balanced tree, would not need.
set min_input_delay 50
if {$design ne "" && ![string match tme_top* $design]} {
  set min_input_delay 75
}
set_input_delay -min $min_input_delay -clock clk [all_inputs -no_clocks]

# The SoC asserts rst_ni asynchronously and releases it from its own reset synchronizer on this
# clock. Its net reaches every flop and has no buffer tree before placement, so the release is
# timed by the SoC integration and not here.
set_false_path -from [get_ports rst_ni]
