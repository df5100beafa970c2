# Records and progress of tme_out of the small build, with results, marks and the write slave
# free, and CTUs of at most two block rows and columns, so that the field bursts are shorter than
# the record as in both builds. The record task cuts the lane to one PU, so a record is four
# beats, and the progress task to five PUs, so eight beats, with the release proved within
# 16 + 8 + 8 ready cycles. Both are bounded to 48 cycles, a whole CTU and the start of the next,
# because pdr had not closed either after ten minutes.
[tasks]
record
progress

[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_record_dut.sv tme_fv_record_check.sv tme_fv_progress_check.sv tme_fv_record.sv -f checks.f -f lanes.f --top tme_fv_record --blackboxed-module tme_fv_record_dut
delete =tme_fv_record_dut
read_slang --ignore-assertions -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_record_dut.sv -f lanes.f --top tme_fv_record_dut
setparam -unset LanePus tme_fv_record/t:tme_fv_record_dut
setparam -unset Cfg tme_fv_record/t:tme_fv_record_dut
hierarchy -top tme_fv_record
prep -top tme_fv_record
memory_map
opt_clean
setundef -undriven -anyseq

[file lanes.f]
record: -G LanePus=1
progress: -G LanePus=5

[file checks.f]
record: -G CheckProgress=0 -G FieldBlocks=2
progress: -G CheckRecord=0 -G Overhead=8 -G FieldBlocks=2

[files]
rtl ../rtl
tme_fv_record_dut.sv
tme_fv_record_check.sv
tme_fv_progress_check.sv
tme_fv_record.sv
