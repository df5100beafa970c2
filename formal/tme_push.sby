# PUSH writes through tme_regs of the small build, every input other than APB free, with the
# microcode RAM and the job checks cut away
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_push_dut.sv tme_fv_push_check.sv tme_fv_push.sv --top tme_fv_push --blackboxed-module tme_fv_push_dut
delete =tme_fv_push_dut
read_slang --ignore-assertions -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_push_dut.sv --top tme_fv_push_dut --blackboxed-module tme_ram_sp --blackboxed-module tme_regs_check
cutpoint -blackbox
setparam -unset CountBits tme_fv_push/t:tme_fv_push_dut
hierarchy -top tme_fv_push
prep -top tme_fv_push
memory_map
opt_clean
setundef -undriven -anyseq

[files]
rtl ../rtl
tme_fv_push_dut.sv
tme_fv_push_check.sv
tme_fv_push.sv
