# Hold repair after the clock tree, with room for more buffers than the flow allows. A unit's
# inputs count only the smallest tree of a neighbour, so inputs of a unit with a deeper tree of
# its own still need some delay.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 80 -verbose
detailed_placement
