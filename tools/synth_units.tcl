# Per-unit figures from the synthesis reports, sourced by synth.tcl

proc read_file {path} {
  set file [open $path]
  set text [read $file]
  close $file
  return $text
}

proc write_file {path text} {
  set file [open $path w]
  puts -nonewline $file $text
  close $file
}

# Unit of a cell or endpoint name, from the instance names u_NAME of tme_top
proc unit_of_name {name units} {
  foreach unit $units {
    set instance u_[string range $unit 4 end]
    if {[regexp "(^|\[./\])(.*?$instance)\[./\]" $name -> _ path]} {
      return [list $unit [string trimleft "$path" ./]]
    }
  }
  return [list glue -]
}

# One row per unit from the report by module: each module's own cells, kept units by name and
# variant (tme_hv__HASH, tme_hv$1), and the rest as top glue
proc unit_table {cells_file units out_file} {
  set module ""
  foreach line [split [read_file $cells_file] \n] {
    if {[regexp {^=== (.+) ===$} $line -> module]} {
      if {$module eq "design hierarchy"} {
        break
      }
      lappend modules $module
      set own($module) {0 0 0 0 0}
      set children($module) {}
    } elseif {[regexp {^\s+(\d+)\s+([\d.]+)\s+(\S+)$} $line -> count area cell] && $cell ne "cells"} {
      lassign $own($module) cells total registers macros bits
      set cells [expr {$cells + $count}]
      set total [expr {$total + $area}]
      if {[regexp {^(DFF|DHL|DLL)} $cell]} {
        set registers [expr {$registers + $count}]
      }
      if {[regexp {^fake\w+_(\d+)x(\d+)$} $cell -> depth width]} {
        set macros [expr {$macros + $count}]
        set bits [expr {$bits + $count * $depth * $width}]
      }
      set own($module) [list $cells $total $registers $macros $bits]
    } elseif {[regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> count child] && $child ni {ports submodules}} {
      lappend children($module) $child $count
    }
  }

  # Instances of each module, from the top (the last module of the report) down
  set order [list [lindex $modules end]]
  set places([lindex $modules end]) 1
  set top_base [regsub {(__|\$).*} [lindex $modules end] {}]
  set unit([lindex $modules end]) [expr {$top_base in $units ? $top_base : "glue"}]
  for {set i 0} {$i < [llength $order]} {incr i} {
    set module [lindex $order $i]
    foreach {child count} $children($module) {
      if {![info exists places($child)]} {
        set places($child) 0
        lappend order $child
      }
      incr places($child) [expr {$places($module) * $count}]
      set base [regsub {(__|\$).*} $child {}]
      set unit($child) [expr {$base in $units ? $base : $unit($module)}]
    }
  }

  foreach name [concat $units glue] {
    set sum($name) {0 0 0 0 0 0}
  }
  foreach module $order {
    set row $sum($unit($module))
    set base [regsub {(__|\$).*} $module {}]
    if {$base eq $unit($module)} {
      lset row 0 [expr {[lindex $row 0] + $places($module)}]
    }
    foreach figure $own($module) index {1 2 3 4 5} {
      lset row $index [expr {[lindex $row $index] + $places($module) * $figure}]
    }
    set sum($unit($module)) $row
  }

  set format "%-10s %9s %10s %12s %10s %7s %11s\n"
  set text [format $format unit instances cells area registers macros "macro bits"]
  set total {0 0 0 0 0 0}
  foreach name [concat $units glue] {
    lassign $sum($name) instances cells area registers macros bits
    if {$name ne "glue" && $instances == 0} {
      continue
    }
    append text [format $format [expr {$name eq "glue" ? "top glue" : $name}] \
      [expr {$name eq "glue" ? "-" : $instances}] $cells [format %.1f $area] $registers $macros $bits]
    foreach index {1 2 3 4 5} {
      lset total $index [expr {[lindex $total $index] + [lindex $sum($name) $index]}]
    }
  }
  lassign $total - cells area registers macros bits
  append text [format $format total - $cells [format %.1f $area] $registers $macros $bits]
  write_file $out_file $text
}

# The worst endpoints of the design with their units, and the worst path of each unit
proc unit_paths {out_dir units} {
  set lines [lsearch -all -inline [split [read_file $out_dir/endpoints_all.txt] \n] Endpoint*]
  set worst ""
  set count 0
  set firsts ""
  foreach line $lines {
    regexp {^Endpoint ([^ ,]+), slack ([^ ,]+)} $line -> endpoint slack
    lassign [unit_of_name $endpoint $units] unit instance
    if {[incr count] <= 10} {
      append worst [format "%-9s %-10s %-24s %s\n" $slack $unit $instance $endpoint]
    }
    if {![info exists seen($unit)]} {
      set seen($unit) $endpoint
      append firsts [format "%-9s %-10s %-24s %s\n" $slack $unit $instance $endpoint]
    }
  }
  write_file $out_dir/worst_endpoints.txt $worst
  write_file $out_dir/unit_worst.txt $firsts
  write_file $out_dir/unit_paths.txt ""
  foreach unit [concat $units glue] {
    if {[info exists seen($unit)]} {
      report_checks -to [list $seen($unit)] >> $out_dir/unit_paths.txt
    }
  }
}
