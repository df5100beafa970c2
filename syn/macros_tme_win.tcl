# Macro placement of tme_win: two columns on the west and east edges of the core, every macro
# facing the core. The rows stop MACRO_ROWS_HALO_X short of the pins to leave them a channel.
source [file join [file dirname [info script]] macros.tcl]

# Pins sit 0.144 um apart from 0.06 um above the macro's edge, so a macro whose edge is on the
# 0.048 um grid of M4 has every pin on a track. Every macro height is a multiple of that grid.
set track 0.048

# Stacked macros stand 0.48 um apart. The lowest pin of a macro is 0.048 um above its edge, and
# the router could not keep its wire far enough from the obstruction of an abutting macro below.
set gap 0.48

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

# Both columns start at the same height, centred on the macros of the taller east one without
# their gaps
set span 0.0
foreach inst $east {
  set span [expr {$span + [lindex [macro_size $inst] 1]}]
}
if {$span > $core_uy - $core_ly} {
  error "east column of $span um does not fit the core"
}
set y [column_bottom $span $track]

place_column $west $core_lx $y east $gap $track
set width [lindex [macro_size [lindex $east 0]] 0]
place_column $east [expr {$core_ux - $width}] $y west $gap $track

report_macros
