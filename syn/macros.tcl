# Core bounds and column placing shared by the macro placement scripts of the units

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

proc snap {value grid} {
  return [expr {round($value / $grid) * $grid}]
}

# Width and height in um
proc macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {[$master getWidth] / double($dbu)}] \
    [expr {[$master getHeight] / double($dbu)}]]
}

# Lower edge of a column of the given height centred on the core, or between ly and uy
proc column_bottom {span grid {ly ""} {uy ""}} {
  if {$ly eq ""} {
    set ly $::core_ly
    set uy $::core_uy
  }
  return [snap [expr {($ly + $uy - $span) / 2}] $grid]
}

# Every macro has all its signal pins on one long side, on M4, which faces west in R0, so a
# column whose pins face east is mirrored. The macros stack upwards from x y with gap um between
# them, each lower edge snapped to the grid.
proc place_column {insts x y facing gap grid {status LOCKED}} {
  set orientation [dict get {west R0 east MY} $facing]
  foreach inst $insts {
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
    $inst setPlacementStatus $status
    set height [lindex [macro_size $inst] 1]
    set y [snap [expr {$y + $height + $gap}] $grid]
  }
}

proc report_macros {} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  foreach inst [find_macros] {
    set box [$inst getBBox]
    puts [format "macro %s %s at %.3f %.3f to %.3f %.3f" [$inst getName] [$inst getOrient] \
      [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
      [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
  }
}

# Pairs of columns
# The router cannot reach pins that face another macro's back. So we join two columns back to
# back and turn each column's pins away from its partner into a channel of cells. Each group of
# macros fills one pair, and the pairs are spread evenly across the core. Each macro starts on the
# first row boundary at or above the top of the one below it, a y on 2.16 um, which puts every
# pin on an M4 track.
set pair_x_grid 0.432
set pair_y_grid 2.16

# The west column's pins must lie between M5 tracks as the east column's do. Where a pin sits on
# a track the router drops a via onto it, and the via's M4 pad breaks the spacing to the macro's
# own M4 blockage 76 nm away.
set m5_pitch 0.048
set pin_half_width 0.012

# Backs of a pair at least 0.2 um apart, because the router counts the spacing between the two
# macros' blockages on M1 to M3, and 8 nm broke it at every macro
set back_gap 0.2

# Column order by RAM, then by its column and row of macros
proc column_key {name} {
  set row 0
  set column 0
  regexp {g_row\\?\[(\d+)\\?\]} $name -> row
  regexp {g_col\\?\[(\d+)\\?\]} $name -> column
  return [format "%s %04d %04d" [regsub {g_macros.*} $name ""] $column $row]
}

proc by_column {a b} {
  return [string compare [column_key $a] [column_key $b]]
}

# The pairs share the core, or the area lx ly ux uy
proc place_pairs {groups {area {}}} {
  if {![llength $area]} {
    set area [list $::core_lx $::core_ly $::core_ux $::core_uy]
  }
  lassign $area lx ly ux uy

  set pair_pitch [expr {($ux - $lx) / [llength $groups]}]
  set pair_index 0
  foreach names $groups {
    set names [lsort -command by_column $names]
    set half [expr {([llength $names] + 1) / 2}]
    set columns [list [lrange $names 0 [expr {$half - 1}]] [lrange $names $half end]]
    set center [snap [expr {$lx + ($pair_index + 0.5) * $pair_pitch}] $::pair_x_grid]

    foreach column $columns facing {west east} {
      set insts [lmap name $column {$::block findInst $name}]
      lassign [macro_size [lindex $insts 0]] width height
      if {$facing eq "west"} {
        set offset [expr {fmod($center + $width - 2 * $::pin_half_width, $::m5_pitch)}]
        set x [expr {floor(($center - $width - $::back_gap - $offset) / $::m5_pitch) * $::m5_pitch
          + $offset}]
      } else {
        set x $center
      }

      set pitch [expr {ceil($height / $::pair_y_grid) * $::pair_y_grid}]
      set y [column_bottom [expr {[llength $insts] * $pitch}] $::pair_y_grid $ly $uy]
      place_column $insts $x $y $facing [expr {$pitch - $height}] $::pair_y_grid FIRM
    }
    incr pair_index
  }
}
