# Macro placement of a tme_fme patch RAM, one column pair for each piece
source [file join [file dirname [info script]] macros.tcl]

# A piece's enable and address registers drive its own macros alone, so they stay together
set groups {}
foreach inst [find_macros] {
  set name [$inst getName]
  if {![regexp {g_piece\\?\[(\d+)\\?\]} $name -> piece]} {
    error "macros_tme_fme_patch_ram: $name belongs to no piece"
  }
  dict lappend groups $piece $name
}
place_pairs [lmap piece [lsort -integer [dict keys $groups]] {dict get $groups $piece}]

report_macros
