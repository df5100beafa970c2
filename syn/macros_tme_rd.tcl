# Both burst address macros of tme_rd in one column near the left edge, pins facing the core
source [file join [file dirname [info script]] macros.tcl]

# The pins lie on the M4 tracks when the macro's lower edge is on their 0.048 um grid. The
# column stands 4 um in from the core, so that the unit's own pins on that edge keep a channel.
set track 0.048
set inset 4.0
set gap 2.16

set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]]
if {[llength $macros] != 2} {
  error "expected the two burst address macros, found [llength $macros]"
}

set height [lindex [macro_size [lindex $macros 0]] 1]
set x [snap [expr {$core_lx + $inset}] $track]
set y [column_bottom [expr {2 * $height + $gap}] $track]
place_column $macros $x $y east $gap $track

report_macros
