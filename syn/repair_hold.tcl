# Hold repair after the clock tree, with room for more buffers than the flow allows. A unit's
# inputs count only the smallest tree of a neighbour, so inputs of a unit with a deeper tree of
# its own still need some delay. A unit that sets HOLD_SLACK_MARGIN aims past zero here too,
# because the flow's later hold repair has no buffers left to spend.
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]
estimate_parasitics -placement
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 80 -verbose
detailed_placement
