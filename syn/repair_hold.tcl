# Hold repair after the clock tree, with room for more buffers than the flow allows
source [file join [file dirname [info script]] register_clocks.tcl]
estimate_parasitics -placement
anchor_min_inputs

# A unit that sets HOLD_SLACK_MARGIN aims past zero here too, because the flow's later hold
# repair has no buffers left to spend
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 80 -verbose
detailed_placement
