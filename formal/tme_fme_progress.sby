# Progress of a refinement lane: once tme_fme takes a CTU, it offers the CTU to tme_out in exactly
# the cycle its job's flags give, with every read granted at once and tme_bi always ready. The
# wrapper starts one job right after reset and hands over one CTU, and leaves the job's fields,
# the CTU, the integer results and every RAM's read data to the prover. The copy task proves the
# small build's copy-only CTU offered 173 cycles after its take, to a depth past that offer. A
# refining CTU is offered only after 9,365 cycles, out of reach of bmc: each frame holds about
# 9,500 variables of free table data, and bmc3 needed about five minutes for its first 270
# frames. The simulator tests that bind the same check cover refining CTUs instead.
# The interpolator's filter loops unroll past the front end's default limit of 4,000, so the unit
# is read with a higher one.
[tasks]
copy

[options]
mode bmc
copy: depth 180

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_fme_dut.sv tme_fv_fme_check.sv tme_fv_fme.sv -f flags.f --top tme_fv_fme --blackboxed-module tme_fv_fme_dut
delete =tme_fv_fme_dut
read_slang --ignore-assertions --unroll-limit=16384 -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_fme_dut.sv --top tme_fv_fme_dut --blackboxed-module tme_ram_1r1w
cutpoint -blackbox
setparam -unset Large tme_fv_fme/t:tme_fv_fme_dut
setparam -unset Cfg tme_fv_fme/t:tme_fv_fme_dut
setparam -unset Slots tme_fv_fme/t:tme_fv_fme_dut
setparam -unset Bits tme_fv_fme/t:tme_fv_fme_dut
hierarchy -top tme_fv_fme
prep -top tme_fv_fme
memory_map
opt_clean
setundef -undriven -anyseq

[file flags.f]
copy: -G Refine=0 -G CopyCycles=173

[files]
rtl ../rtl
tme_fv_fme_dut.sv
tme_fv_fme_check.sv
tme_fv_fme.sv
