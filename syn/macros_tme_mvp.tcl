# Macro columns of tme_mvp on the left and right edges of the core, pins facing inwards
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

# Pins sit 0.144 um apart from 0.06 um above the macro's edge, so a macro whose edge is on the
# 0.048 um grid of M4 has every pin on a track.
set track 0.048
set gap 2.16

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

# Result halves and line buffer
set results {}
set line_macros {}
foreach inst [find_macros] {
  set name [$inst getName]
  set result_pattern {g_half\\?\[(\d)\\?\]\..*g_row\\?\[(\d)\\?\]\.g_col\\?\[(\d)\\?\]}
  if {[regexp $result_pattern $name -> half row col]} {
    dict set results $half [expr {2 * $row + $col}] $inst
  } elseif {[regexp {u_line\..*g_row\\?\[(\d)\\?\]} $name -> row]} {
    dict set line_macros $row $inst
  } else {
    error "no place for macro $name"
  }
}
if {[dict size $results] != 2 || [dict size $line_macros] != 2} {
  error "expected two result halves and two line macros"
}

# One half per column, with a line macro in its middle. The left column is mirrored so that its
# pins face the core.
foreach side {0 1} {
  set half [dict get $results $side]
  if {[dict size $half] != 4} {
    error "expected four macros in result half $side"
  }
  set column [list [dict get $half 0] [dict get $half 1] [dict get $line_macros $side] \
    [dict get $half 2] [dict get $half 3]]

  set master [[lindex $column 0] getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  set span [expr {5 * $height + 4 * $gap}]
  set bottom [snap [expr {($core_bottom + $core_top - $span) / 2}] $track]

  if {$side == 0} {
    set x $core_left
    set orientation MY
  } else {
    set x [expr {$core_right - $width}]
    set orientation R0
  }

  set y $bottom
  foreach inst $column {
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation \
      -exact
    $inst setPlacementStatus LOCKED
    set y [snap [expr {$y + $height + $gap}] $track]
  }
}

# Placement for the log
foreach inst [find_macros] {
  set box [$inst getBBox]
  puts [format "macro %s %s at %.3f %.3f" [$inst getName] [$inst getOrient] \
    [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}]]
}
