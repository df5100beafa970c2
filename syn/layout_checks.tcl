# Setup, hold, recovery and removal at each corner, design-rule limits and the nets left without
# wires, after the final extraction
source [file join [file dirname [info script]] register_clocks.tcl]
set report [file join $::env(REPORTS_DIR) 6_checks.rpt]
set file [open $report w]

# The detailed routes move the clock arrivals by a picosecond or so, which can make another
# register the earliest. The min inputs are anchored again on the extracted wires before any
# slack is taken, and the reference that the layout steps repaired against is kept for the log.
set layout_references [min_input_references]
anchor_min_inputs
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    puts $file [format "%s %s worst slack %.1f" $corner $check $slack]
  }
}

# Recovery and removal at the clear and set pins, from rst_ni
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $delay -scenes $corner \
      -group_path_count 1]
    if {[llength $ends] == 1} {
      set slack [get_property [lindex $ends 0] slack]
      puts $file [format "%s %s worst slack %.1f" $corner $check $slack]
    }
  }
}

# The reference of the min input delays against the register clock pin that the tree reaches
# first. The inputs change at the earlier reference at each corner.
set references [min_input_references]
foreach corner $::env(CORNERS) {
  foreach {label names} [list "layout min input reference" $layout_references \
                             "min input reference" $references] {
    set reference [earliest_reference $corner $names]
    if {$reference ne {}} {
      puts $file [format "%s %s %.3f at %s" $corner $label [lindex $reference 1] \
        [lindex $reference 0]]
    }
  }
  lassign [earliest_register_clock $corner] pin arrival
  puts $file [format "%s earliest register clock %.3f at %s" $corner $arrival $pin]
}

puts $file "max slew violations [sta::max_slew_violation_count]"
puts $file "max capacitance violations [sta::max_capacitance_violation_count]"

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {![$net isSpecial] && [$net getITermCount] + [$net getBTermCount] > 1
      && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $file "unrouted nets $unrouted"
close $file

# Worst slew and capacitance ends, and the worst recovery and removal paths, for the log
report_check_types -max_slew -max_capacitance -violators
foreach corner $::env(CORNERS) {
  report_checks -path_group asynchronous -path_delay min_max -scenes $corner
}
