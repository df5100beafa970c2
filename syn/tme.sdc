# Engine clock and port timing, in the picoseconds of the ASAP7 libraries
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# The SoC launches and captures every port on the same clock and takes half the period on its
# side. Its flops change an input no sooner than 50 ps after the edge and need what we drive held
# for 10 ps after it.
#
# A unit laid out alone faces the other units instead, whose flops are taken to launch and capture
# within 30% of the period of its ports. That leaves 40% for the paths that pass through a unit
# from port to port (such as job_i to done_o of tme_seq), which the SoC's half period would leave
# none. The whole block, laid out at once, keeps the SoC's figures.
set port_share 0.5
if {[info exists ::env(DESIGN_NAME)] && ![string match tme_top* $::env(DESIGN_NAME)]} {
  set port_share 0.3
}
set port_delay [expr {$port_share * $clock_period}]
set_input_delay -max $port_delay -clock clk [all_inputs -no_clocks]
set_input_delay -min 50 -clock clk [all_inputs -no_clocks]
set_output_delay -max $port_delay -clock clk [all_outputs]
set_output_delay -min -10 -clock clk [all_outputs]

# The SoC asserts rst_ni asynchronously and releases it from its own reset synchronizer on this
# clock. Its net reaches every flop and has no buffer tree before placement, so the release is
# timed by the SoC integration and not here.
set_false_path -from [get_ports rst_ni]
