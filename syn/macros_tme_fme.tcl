# Placement of tme_fme around its hardened blocks
source [file join [file dirname [info script]] macros.tcl]

# A block's origin on 1.728 um and 8.64 um keeps its pins and rows on the tracks and rows of the
# top, whatever the layer
set block_x_grid 1.728
set block_y_grid 8.64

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

# Patch RAMs in a column on the west
# Every bit of the write data has its pin at the same place on all three RAMs, so the wires of
# equal pins run beside the column. In a row they ran across the RAMs, where only M8 and M9 are
# free, and global routing failed.
lassign [macro_size [lindex $patch_rams 0]] ram_width ram_height
set ram_x [expr {$core_lx + 30}]
foreach inst $patch_rams index {0 1 2} {
  place_block $inst $ram_x [expr {$core_ly + 8 + $index * ($ram_height + 25)}]
}

# Interpolator and SATD east of them
# The channel between holds the half select of the read and the loader, which write and read
# every RAM.
set channel 120
lassign [macro_size $interp] interp_width interp_height
set interp_x [expr {$ram_x + $ram_width + $channel}]
set interp_y [expr {($core_ly + $core_uy - $interp_height) / 2 - 60}]
place_block $interp $interp_x $interp_y
set satd_x [expr {$interp_x + $interp_width + 30}]
place_block $satd $satd_x [expr {$interp_y + 20}]

# Table and result RAMs in one column pair above the SATD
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
place_pairs [list $names] [list $satd_x [expr {$interp_y + 150}] $core_ux $core_uy]

report_macros
