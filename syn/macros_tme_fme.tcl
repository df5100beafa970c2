# Placement of tme_fme around its hardened blocks
source [file join [file dirname [info script]] macros.tcl]

# A block's origin on 1.728 um and 8.64 um keeps its pins and rows on the tracks and rows of the
# top, whatever the layer
set block_x_grid 1.728
set block_y_grid 8.64

# Space left around a block for the wires to its pins
set block_gap 20

proc place_block {inst x y} {
  place_macro -macro_name [$inst getName] -orientation R0 -exact \
    -location [list [snap $x $::block_x_grid] [snap $y $::block_y_grid]]
  $inst setPlacementStatus LOCKED
}

proc instances_of {master} {
  return [lsort [lmap inst [find_macros] {
    if {[[$inst getMaster] getName] ne $master} continue
    set inst
  }]]
}

set patch_rams [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
  [instances_of tme_fme_patch_ram]]
set interp [instances_of tme_fme_interp]
set satd [instances_of tme_fme_satd]
if {[llength $patch_rams] != 3 || [llength $interp] != 1 || [llength $satd] != 1} {
  error "macros_tme_fme: expected three patch RAMs, one interpolator and one SATD"
}

# Patch RAMs along the bottom
# Their pins keep off the bottom edge, and the gaps between them carry the wires of their sides
lassign [macro_size [lindex $patch_rams 0]] ram_width ram_height
set ram_pitch [expr {($core_ux - $core_lx) / 3}]
foreach inst $patch_rams index {0 1 2} {
  place_block $inst [expr {$core_lx + ($index + 0.5) * $ram_pitch - $ram_width / 2}] \
    [expr {$core_ly + 4}]
}

# Interpolator and SATD above them
# The channel between holds the half select of the read and the loader, which write and read
# every RAM. The interpolator stands over the middle RAM and the SATD east of it.
set channel 120
lassign [macro_size $interp] interp_width interp_height
set upper_y [expr {$core_ly + 4 + $ram_height + $channel}]
set interp_x [expr {($core_lx + $core_ux - $interp_width) / 2}]
place_block $interp $interp_x $upper_y
place_block $satd [expr {$interp_x + $interp_width + $block_gap + 10}] [expr {$upper_y + 20}]

# Table and result RAMs in one column pair west of the interpolator
set names {}
foreach inst [find_macros] {
  set name [$inst getName]
  if {[string match "*u_table.*" $name] || [string match "*u_result.*" $name]} {
    lappend names $name
  }
}
if {[llength $names] + 5 != [llength [find_macros]]} {
  error "macros_tme_fme: [llength $names] table and result RAMs of [llength [find_macros]] macros"
}
place_pairs [list $names] [list $core_lx $upper_y [expr {$interp_x - $block_gap}] $core_uy]

report_macros
