# tme_skid with a two-bit payload
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL tme_skid.sv tme_fv_skid_dut.sv tme_fv_skid.sv --top tme_fv_skid --blackboxed-module tme_fv_skid_dut
delete =tme_fv_skid_dut
read_slang --ignore-assertions tme_skid.sv tme_fv_skid_dut.sv --top tme_fv_skid_dut
setparam -unset Width tme_fv_skid/t:tme_fv_skid_dut
hierarchy -top tme_fv_skid
prep -top tme_fv_skid
setundef -undriven -anyseq

[files]
../rtl/common/tme_skid.sv
tme_fv_skid_dut.sv
tme_fv_skid.sv
