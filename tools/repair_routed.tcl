# Repair on the routed design, run after detailed routing (POST_DETAIL_ROUTE_TCL)
# Hold, setup and the slew and load limits are repaired on extracted wires, and each round's
# touched nets are routed again in place. The rounds' routing stops after 25 minutes so that a
# slow round cannot hold up the layout, and finish_route then mends what markers are left.
set repair_args {}
foreach {name option} {ROUTED_HOLD_MARGIN -hold_margin ROUTED_SETUP_MARGIN -setup_margin} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    lappend repair_args $option $::env($name)
  }
}

set design_args {}
foreach {name option} {SLEW_MARGIN -slew_margin CAP_MARGIN -cap_margin} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    lappend design_args $option $::env($name)
  }
}

define_process_corner -ext_model_index 0 X
repair_routed_timing {*}$repair_args \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -design_args $design_args \
  -route_args [concat $::additional_args -droute_time_limit 1500]

# Markers left by the rounds, then the count that the report takes
puts "markers left after finish_route: [finish_route]"
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
