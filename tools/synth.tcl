# Synthesis at the ASAP7 slow corner: TOP FILE_LIST SDC OUT_DIR [PARAM=VALUE..]
lassign $argv top file_list sdc out_dir
set params [lrange $argv 4 end]
source [file join [file dirname [info script]] synth_units.tcl]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Standard cells first, since the first library sets the time unit; then the macros
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} \
  [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]]
read_liberty [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]]

# Sources of the file list and of the lists it names with -f, without their comments
proc read_list {file_list} {
  set sources {}
  set list_file [open $file_list]
  foreach line [split [read $list_file] \n] {
    set line [string trim $line]
    if {[string match "-f *" $line]} {
      lappend sources {*}[read_list [string trim [string range $line 3 end]]]
    } elseif {$line ne "" && ![string match //* $line]} {
      lappend sources $line
    }
  }
  close $list_file
  return $sources
}
set sources [read_list $file_list]

set read_args [list -top $top]
foreach param $params {
  lappend read_args -parameter $param
}

# SYNTH_BLACKBOXES names modules that stay instances with no body, such as the engines of tme_tile2
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend read_args -blackbox $module
  }
}

# Units stay modules of their own at the top level, for the unit table and the unit layouts.
# Each is built in place with the timing of the whole design.
set units {tme_regs tme_rd tme_win tme_hv tme_sad tme_seq tme_mvp tme_fme tme_bi tme_out}
if {[string match tme_top* $top]} {
  set kept {}
  foreach unit $units {
    # The small build's top has no bi-prediction unit, and an unknown name is an error
    if {$unit eq "tme_bi" && [string match *_small $top]} continue
    if {"rtl/$unit.sv" in $sources} {
      lappend kept $unit
    }
  }
  set_keep_hierarchy -in_place {*}$kept
}

read_rtl {*}$read_args {*}$sources
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Aim at 85% of the period. The estimate spends every spare picosecond on area at the default
# aim, which leaves some path at the edge once layout adds its buffers; this tightens the target
# and costs well under 1% of area.
set_layout_estimate -figures {aim 0.85}
read_sdc $sdc

# SYNTH_STAGES keeps the inner stages for the equivalence check. They do not change the netlist.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  file mkdir $::env(SYNTH_STAGES)
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

write_netlist $out_dir/netlist.v
report_results > $out_dir/results.txt
report_worst_slack -max > $out_dir/worst_slack.txt
report_tns -max > $out_dir/tns.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
unit_table $out_dir/cells.txt $units $out_dir/units.txt
report_checks -path_count 200000 -format end > $out_dir/endpoints_all.txt
unit_paths $out_dir $units
report_results
report_worst_slack -max
puts [read_file $out_dir/units.txt]
