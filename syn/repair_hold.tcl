# Hold repair with room for more buffers than the flow allows. A unit's inputs may change 50 ps
# after the clock edge, before the clock tree reaches its flops, so most input paths need delay.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 80 -verbose
detailed_placement
