# tme_fork and tme_join with the token FIFO of one lane stage of the top level, at one and two lanes
[tasks]
lanes1
lanes2

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL rtl/tme_pkg.sv rtl/common/tme_fifo.sv rtl/common/tme_fork.sv rtl/common/tme_join.sv tme_fv_fork_dut.sv tme_fv_fork_check.sv tme_fv_fork.sv -f lanes.f --top tme_fv_fork --blackboxed-module tme_fv_fork_dut
delete =tme_fv_fork_dut
read_slang --ignore-assertions rtl/tme_pkg.sv rtl/common/tme_fifo.sv rtl/common/tme_fork.sv rtl/common/tme_join.sv tme_fv_fork_dut.sv -f lanes.f --top tme_fv_fork_dut
setparam -unset Lanes tme_fv_fork/t:tme_fv_fork_dut
setparam -unset Depth tme_fv_fork/t:tme_fv_fork_dut
hierarchy -top tme_fv_fork
prep -top tme_fv_fork
memory_map
setundef -undriven -anyseq

[file lanes.f]
lanes1: -G Lanes=1
lanes2: -G Lanes=2

[files]
rtl/tme_pkg.sv ../rtl/tme_pkg.sv
rtl/common/tme_fifo.sv ../rtl/common/tme_fifo.sv
rtl/common/tme_fork.sv ../rtl/common/tme_fork.sv
rtl/common/tme_join.sv ../rtl/common/tme_join.sv
tme_fv_fork_dut.sv
tme_fv_fork_check.sv
tme_fv_fork.sv
