# Macro placement of tme_win: two columns on the west and east edges of the core, every macro
# facing the core. The west column is mirrored, since the macros have all their pins on the
# west side, and the rows stop MACRO_ROWS_HALO_X short of the pins to leave them a channel.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

# Pins sit 0.144 um apart from 0.06 um above the macro's edge, so a macro whose edge is on the
# 0.048 um grid of M4 has every pin on a track. Every macro height is a multiple of that grid.
set track 0.048

# Stacked macros stand 0.48 um apart. The lowest pin of a macro is 0.048 um above its edge, and
# the router could not keep its wire far enough from the obstruction of an abutting macro below.
set gap 0.48

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

proc size_of {inst dbu} {
  set master [$inst getMaster]
  return [list [expr {[$master getWidth] / double($dbu)}] \
    [expr {[$master getHeight] / double($dbu)}]]
}

# Ring slots by slot and column, source bank by column
set ring [dict create]
set source [dict create]
foreach inst [find_macros] {
  set name [$inst getName]
  if {[regexp {u_ring\.g_slot\\?\[(\d)\\?\]\..*g_col\\?\[(\d)\\?\]} $name -> slot col]} {
    dict set ring $slot $col $inst
  } elseif {[regexp {u_src\..*g_col\\?\[(\d)\\?\]} $name -> col]} {
    dict set source $col $inst
  } else {
    error "no place for macro $name"
  }
}
if {[dict size $ring] != 6 || [dict size $source] != 8} {
  error "expected six ring slots and eight source macros"
}

# Slots 0 and 1 and the source bank on the west, slots 2 to 5 on the east. The two macros of a
# slot sit one above the other.
set west {}
foreach slot {0 1} {
  foreach col {0 1} {
    lappend west [dict get $ring $slot $col]
  }
}
foreach col {0 1 2 3 4 5 6 7} {
  lappend west [dict get $source $col]
}
set east {}
foreach slot {2 3 4 5} {
  foreach col {0 1} {
    lappend east [dict get $ring $slot $col]
  }
}

# Both columns start at the same height, centred on the taller east one
set span 0.0
foreach inst $east {
  set span [expr {$span + [lindex [size_of $inst $dbu] 1]}]
}
if {$span > $core_top - $core_bottom} {
  error "east column of $span um does not fit the core"
}
set bottom [snap [expr {($core_bottom + $core_top - $span) / 2}] $track]

foreach column [list $west $east] orientation {MY R0} {
  set y $bottom
  foreach inst $column {
    lassign [size_of $inst $dbu] width height
    if {$orientation eq "MY"} {
      set x $core_left
    } else {
      set x [expr {$core_right - $width}]
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation \
      -exact
    $inst setPlacementStatus LOCKED
    set y [snap [expr {$y + $height + $gap}] $track]
  }
}

foreach inst [find_macros] {
  set box [$inst getBBox]
  puts [format "macro %s %s at %.3f %.3f to %.3f %.3f" [$inst getName] [$inst getOrient] \
    [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
    [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
}
