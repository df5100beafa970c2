# Setup and hold at each corner, design-rule limits and the nets left without wires, after the
# final extraction
set report [file join $::env(REPORTS_DIR) 6_checks.rpt]
set file [open $report w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    puts $file [format "%s %s worst slack %.1f" $corner $check $slack]
  }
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

# Worst slew and capacitance ends, for the log
report_check_types -max_slew -max_capacitance -violators
