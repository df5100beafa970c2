# Both burst address macros of tme_rd in one column near the left edge, pins facing the core
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

# The pins lie on the M4 tracks when the macro's lower edge is on their 0.048 um grid. The
# column stands 4 um in from the core, so that the unit's own pins on that edge keep a channel.
set track 0.048
set inset 4.0
set gap 2.16

proc snap {value step} {
  return [expr {round($value / $step) * $step}]
}

set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]]
if {[llength $macros] != 2} {
  error "expected the two burst address macros, found [llength $macros]"
}

set master [[lindex $macros 0] getMaster]
set height [expr {[$master getHeight] / double($dbu)}]
set span [expr {2 * $height + $gap}]
set x [snap [expr {$core_left + $inset}] $track]
set y [snap [expr {($core_bottom + $core_top - $span) / 2}] $track]

# Mirrored, because the macro has every pin on its left edge
foreach inst $macros {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY -exact
  $inst setPlacementStatus LOCKED
  set y [snap [expr {$y + $height + $gap}] $track]
}

foreach inst $macros {
  set box [$inst getBBox]
  puts [format "macro %s %s at %.3f %.3f" [$inst getName] [$inst getOrient] \
    [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}]]
}
