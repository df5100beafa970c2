# Lane forks and joins of the large build's top level
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_large.f tme_fv_fork_dut.sv tme_fv_fork_check.sv tme_fv_fork.sv --top tme_fv_fork --blackboxed-module tme_fv_fork_dut
delete =tme_fv_fork_dut
read_slang --ignore-assertions -f rtl/macros_sim.f -f rtl/tme_large.f tme_fv_fork_dut.sv --top tme_fv_fork_dut --blackboxed-module tme_rd --blackboxed-module tme_win --blackboxed-module tme_hv --blackboxed-module tme_sad --blackboxed-module tme_seq --blackboxed-module tme_mvp --blackboxed-module tme_fme --blackboxed-module tme_ram_sp --blackboxed-module tme_ram_1r1w --blackboxed-module tme_regs_check --blackboxed-module tme_out_field
cutpoint -blackbox
cutpoint tme_fv_fork_dut/w:u_top.job tme_fv_fork_dut/w:u_top.job_start tme_fv_fork_dut/w:u_top.abort tme_fv_fork_dut/w:u_top.refined_ready
opt_clean
setparam -unset Lanes tme_fv_fork/t:tme_fv_fork_dut
hierarchy -top tme_fv_fork
prep -top tme_fv_fork
memory_map
setundef -undriven -anyseq

[files]
rtl ../rtl
tme_fv_fork_dut.sv
tme_fv_fork_check.sv
tme_fv_fork.sv
