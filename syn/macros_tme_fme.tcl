# Macro placement of tme_fme in back-to-back column pairs
source [file join [file dirname [info script]] macros.tcl]

# Grids of the placement
# The center of a pair is on the sites. A y on 2.16 um is on the rows and puts every pin on an M4
# track.
set x_grid 0.432
set y_grid 2.16

# Pins off the M5 tracks
# The west column's pins must lie between M5 tracks as the east column's do. Where a pin sits
# on a track the router drops a via onto it, and the via's M4 pad breaks the spacing to the
# macro's own M4 blockage 76 nm away.
set m5_pitch 0.048
set pin_half_width 0.012

# Backs of a pair at least 0.2 um apart, because the router counts the spacing between the two
# macros' blockages on M1 to M3, and 8 nm broke it at every macro
set back_gap 0.2

# Macros by group, in the order of the pairs
set groups {}
foreach ram {0 1 2} {
  set names {}
  foreach inst [find_macros] {
    set name [$inst getName]
    if {[regexp {u_patches\..*g_ram\\?\[(\d+)\\?\]} $name -> index] && $index == $ram} {
      lappend names $name
    }
  }
  lappend groups $names
}
set names {}
foreach inst [find_macros] {
  set name [$inst getName]
  if {[string match "*u_table.*" $name] || [string match "*u_result.*" $name]} {
    lappend names $name
  }
}
lappend groups $names

set placed 0
foreach names $groups {
  incr placed [llength $names]
}
if {$placed != [llength [find_macros]]} {
  error "macros_tme_fme: $placed of [llength [find_macros]] macros belong to a column pair"
}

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

# Column pairs across the core
# The router cannot reach pins that face another macro's back. So we join two columns back to
# back and turn each column's pins away from its partner into a wide channel of cells. Each
# patch RAM fills one pair, and the result and table RAMs share the last. Each macro starts on
# the first row boundary at or above the top of the one below it.
set pairs [llength $groups]
set pair_pitch [expr {($core_ux - $core_lx) / $pairs}]

set pair_index 0
foreach names $groups {
  set names [lsort -command by_column $names]
  set half [expr {([llength $names] + 1) / 2}]
  set columns [list [lrange $names 0 [expr {$half - 1}]] [lrange $names $half end]]
  set center [snap [expr {$core_lx + ($pair_index + 0.5) * $pair_pitch}] $x_grid]

  foreach column $columns facing {west east} {
    set insts [lmap name $column {$block findInst $name}]
    lassign [macro_size [lindex $insts 0]] width height
    if {$facing eq "west"} {
      set offset [expr {fmod($center + $width - 2 * $pin_half_width, $m5_pitch)}]
      set x [expr {floor(($center - $width - $back_gap - $offset) / $m5_pitch) * $m5_pitch + $offset}]
    } else {
      set x $center
    }

    set pitch [expr {ceil($height / $y_grid) * $y_grid}]
    set y [column_bottom [expr {[llength $insts] * $pitch}] $y_grid]
    place_column $insts $x $y $facing [expr {$pitch - $height}] $y_grid FIRM
  }
  incr pair_index
}

report_macros
