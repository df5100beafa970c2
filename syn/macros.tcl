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

# Lower edge of a column of the given height centred on the core
proc column_bottom {span grid} {
  return [snap [expr {($::core_ly + $::core_uy - $span) / 2}] $grid]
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
