# Timing of synthesized netlists taken together as written, with the libraries and corner of
# synth.tcl: TOP SDC OUT_DIR NETLIST..
lassign $argv top sdc out_dir
set netlists [lrange $argv 3 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} \
  [lsort [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]]
read_liberty [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]]

# The netlists are flattened as they stand, so nothing is built again
read_verilog {*}$netlists
link_design -as_written $top
read_sdc $sdc

report_worst_slack -max > $out_dir/worst_slack.txt
report_tns -max > $out_dir/tns.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt

# Ports, where the netlists meet their surroundings
report_checks -from [all_inputs -no_clocks] -path_count 5 > $out_dir/inputs.txt
report_checks -to [all_outputs] -path_count 5 > $out_dir/outputs.txt
report_worst_slack -max
report_tns -max
