# Macro columns of tme_mvp on the left and right edges of the core, pins facing inwards
source [file join [file dirname [info script]] macros.tcl]

# Pins sit 0.144 um apart from 0.06 um above the macro's edge, so a macro whose edge is on the
# 0.048 um grid of M4 has every pin on a track.
set track 0.048
set gap 2.16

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

# One half per column, with a line macro in its middle
foreach side {0 1} {
  set half [dict get $results $side]
  if {[dict size $half] != 4} {
    error "expected four macros in result half $side"
  }
  set column [list [dict get $half 0] [dict get $half 1] [dict get $line_macros $side] \
    [dict get $half 2] [dict get $half 3]]

  lassign [macro_size [lindex $column 0]] width height
  set y [column_bottom [expr {5 * $height + 4 * $gap}] $track]
  if {$side == 0} {
    place_column $column $core_lx $y east $gap $track
  } else {
    place_column $column [expr {$core_ux - $width}] $y west $gap $track
  }
}

report_macros
