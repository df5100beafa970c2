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

# Two boundaries split their period 20% to the driver and 80% to the receiver instead, because
# the driver sends a flop's output straight to the port and tme_bi passes both into ready_o in
# the same cycle (a beat is taken only when both lanes offer one and no abort is seen). They are
# the final-prediction valid from tme_fme to tme_bi and the abort from tme_regs to every unit.
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
set driver_share [expr {0.2 * $clock_period}]
if {$design eq "tme_bi"} {
  set_input_delay -max $driver_share -clock clk [get_ports {valid_i[*]}]
} elseif {$design eq "tme_fme"} {
  set_output_delay -max [expr {$clock_period - $driver_share}] -clock clk [get_ports bi_valid_o]
}

# The window data that tme_win sends to tme_fme take the opposite split, 80% to the driver and 20%
# to the receiver. tme_win selects, shifts and pads a read from its RAMs on the way to the port,
# while tme_fme's loader lands every sample straight in a register whose enable comes from its own
# flops.
set window_data {fme_ref_data_o[*] fme_src_data_o[*]}
set landed_data {ref_rd_data_i[*] src_rd_data_i[*]}
if {$design eq "tme_win"} {
  set_output_delay -max $driver_share -clock clk [get_ports $window_data]
} elseif {$design eq "tme_fme"} {
  set_input_delay -max [expr {$clock_period - $driver_share}] -clock clk [get_ports $landed_data]
}

# In a refinement slot of tme_fme the patch read runs from the macros of a patch RAM through the
# half select of tme_fme_patches into the first four taps of the interpolator's horizontal pass.
# The RAM sends its macros' outputs straight to its port but reaches them through its own clock
# tree, which took 320 ps at WC, so it keeps 30% of the period. The taps, whose phase comes from
# a register of the slot, take 60%, because they missed half the period by 90 ps in synthesis.
# The select and the wires between the blocks get the 10% left.
if {$design eq "tme_fme_patch_ram"} {
  set_output_delay -max [expr {0.7 * $clock_period}] -clock clk [get_ports {rd_data_o[*]}]
} elseif {$design eq "tme_fme_interp"} {
  set_input_delay -max [expr {0.4 * $clock_period}] -clock clk [get_ports {patch_i[*] frac_x_i[*]}]
}

if {$design eq "tme_regs"} {
  set_output_delay -max [expr {$clock_period - $driver_share}] -clock clk [get_ports abort_o]
} elseif {$design ne "" && ![string match tme_top* $design]} {
  set_input_delay -max $driver_share -clock clk [get_ports -quiet abort_i]
}

# The SoC changes an input no sooner than 50 ps after the edge. A unit laid out alone is driven by
# a flop of its neighbour instead, which hangs on the same balanced tree in the whole block, so
# its inputs change no sooner than the earliest clock arrival at one of the unit's own registers
# plus the fastest DFFHQNx1 clock-to-Q (32 ps). Every arrival is ideal before the clock tree, so
# the first register serves as the reference here. syn/repair_hold.tcl moves the reference to the
# register clock pin that the tree reaches first at each corner before its hold repair, and the
# final checks anchor it again on the extracted wires.
if {$design ne "" && ![string match tme_top* $design]} {
  set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
  set_input_delay -min 32 -clock clk -reference_pin $reference [all_inputs -no_clocks]
} else {
  set_input_delay -min 50 -clock clk [all_inputs -no_clocks]
}

# The SoC asserts rst_ni asynchronously and releases it on this clock with the same delays as any
# other input, so the layouts time recovery and removal at every clear pin. Synthesis builds no
# buffer tree for a net that reaches every flop of the block, and that one far-missed path would
# relax the whole clock, so the release is a false path there. The flow exports RESULTS_DIR to
# every step that reads this file, and synthesis does not.
if {![info exists ::env(RESULTS_DIR)]} {
  set_false_path -from [get_ports rst_ni]
}
