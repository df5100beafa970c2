# Clock arrivals at the register clock pins of a unit, in the layout's hooks

# The register clock pin that the tree reaches first at a corner, and its early arrival
proc earliest_register_clock {corner} {
  with_output_to_variable text {
    report_clock_latency -clock clk -scenes $corner -digits 3
  }
  set rising 0
  foreach line [split $text \n] {
    if {[string match "rise -> rise*" [string trim $line]]} {
      set rising 1
    } elseif {$rising && [regexp {^\s*(-?[\d.]+)\s+network latency (\S+)$} $line -> arrival pin]} {
      return [list $pin $arrival]
    }
  }
  error "no earliest register clock at $corner in report_clock_latency"
}

# Early arrival of the rising clock edge at a pin
proc clock_arrival {corner pin} {
  with_output_to_variable text {
    report_arrival -scene $corner -digits 3 $pin
  }
  if {![regexp {\(clk \^\) r (-?[\d.]+):} $text -> arrival]} {
    error "no rising clock arrival at [get_full_name $pin] at $corner"
  }
  return $arrival
}

# Reference pins of the min input delays as the constraints now stand
proc min_input_references {} {
  set constraints [file join $::env(REPORTS_DIR) min_input.sdc]
  write_sdc $constraints
  set sdc [open $constraints]
  set references {}
  foreach line [split [read $sdc] \n] {
    if {[regexp {^set_input_delay .* -min .*-reference_pin \[get_pins \{([^\}]+)\}\]} $line -> name]} {
      lappend references $name
    }
  }
  close $sdc
  file delete $constraints
  return [lsort -unique $references]
}

# The earliest of the reference pins at a corner, and its arrival
proc earliest_reference {corner references} {
  set earliest {}
  foreach name $references {
    set arrival [clock_arrival $corner [get_pins $name]]
    if {$earliest eq {} || $arrival < [lindex $earliest 1]} {
      set earliest [list $name $arrival]
    }
  }
  return $earliest
}

# Inputs of a unit change no sooner than the SDC's clock-to-Q (32 ps) after the earliest clock
# arrival at any of its registers. The earliest pin can differ between corners, so each corner's
# own pin becomes a reference, and the earlier of the two holds at each corner.
proc anchor_min_inputs {} {
  set references {}
  foreach corner $::env(CORNERS) {
    lassign [earliest_register_clock $corner] name arrival
    puts "min input reference at $corner: $name, $arrival ps"
    lappend references $name
  }
  set inputs [all_inputs -no_clocks]
  set add {}
  foreach name [lsort -unique $references] {
    set pin [get_pins $name]
    if {[llength $pin] != 1} {
      error "min input reference $name names [llength $pin] pins"
    }
    set_input_delay -min 32 -clock clk -reference_pin $pin {*}$add $inputs
    set add -add_delay
  }
}
