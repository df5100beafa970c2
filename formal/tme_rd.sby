# tme_rd of the small build with two bursts in flight, 14-bit addresses and 2-bit tags. Both
# tasks are bounded, because pdr had not closed either of them after ten minutes.
[tasks]
control
order

[options]
mode bmc
control: depth 14
order: depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL tme_pkg.sv tme_ram_pkg.sv tme_ram_1r1w.sv tme_fifo.sv tme_rd.sv tme_fv_rd_dut.sv tme_fv_rd.sv -f checks.f --top tme_fv_rd --blackboxed-module tme_fv_rd_dut
delete =tme_fv_rd_dut
read_slang --ignore-assertions tme_pkg.sv tme_ram_pkg.sv tme_ram_1r1w.sv tme_fifo.sv tme_rd.sv tme_fv_rd_dut.sv -G Outstanding=2 --top tme_fv_rd_dut
setparam -unset Outstanding tme_fv_rd/t:tme_fv_rd_dut
setparam -unset Cfg tme_fv_rd/t:tme_fv_rd_dut
setparam -unset AddrWidth tme_fv_rd/t:tme_fv_rd_dut
setparam -unset TagWidth tme_fv_rd/t:tme_fv_rd_dut
setparam -unset s tme_fv_rd/t:tme_fv_rd_dut
hierarchy -top tme_fv_rd
prep -top tme_fv_rd
memory_map
setundef -undriven -anyseq

[file checks.f]
-G Outstanding=2
control: -G CheckOrder=0
order: -G CheckControl=0

[files]
../rtl/tme_pkg.sv
../rtl/common/tme_ram_pkg.sv
../rtl/common/tme_ram_1r1w.sv
../rtl/common/tme_fifo.sv
../rtl/tme_rd.sv
tme_fv_rd_dut.sv
tme_fv_rd.sv
