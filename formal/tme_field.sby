# tme_out_field of both builds with 12-bit addresses
[tasks]
small
large

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_field_dut.sv tme_fv_field_check.sv tme_fv_field.sv -f build.f --top tme_fv_field --blackboxed-module tme_fv_field_dut
delete =tme_fv_field_dut
read_slang --ignore-assertions -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_field_dut.sv -f build.f --top tme_fv_field_dut
setparam -unset Large tme_fv_field/t:tme_fv_field_dut
setparam -unset AddrWidth tme_fv_field/t:tme_fv_field_dut
setparam -unset DataBits tme_fv_field/t:tme_fv_field_dut
setparam -unset Cfg tme_fv_field/t:tme_fv_field_dut
hierarchy -top tme_fv_field
prep -top tme_fv_field
setundef -undriven -anyseq

[file build.f]
small: -G Large=0
large: -G Large=1

[files]
rtl ../rtl
tme_fv_field_dut.sv
tme_fv_field_check.sv
tme_fv_field.sv
