# tme_fifo at depths 1 to 4 with a two-bit payload
[tasks]
depth1
depth2
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL tme_fifo.sv tme_fv_fifo_dut.sv tme_fv_fifo.sv -f depth.f --top tme_fv_fifo --blackboxed-module tme_fv_fifo_dut
delete =tme_fv_fifo_dut
read_slang --ignore-assertions tme_fifo.sv tme_fv_fifo_dut.sv -f depth.f --top tme_fv_fifo_dut
setparam -unset Depth tme_fv_fifo/t:tme_fv_fifo_dut
setparam -unset Width tme_fv_fifo/t:tme_fv_fifo_dut
setparam -unset CountBits tme_fv_fifo/t:tme_fv_fifo_dut
hierarchy -top tme_fv_fifo
prep -top tme_fv_fifo
memory_map
setundef -undriven -anyseq

[file depth.f]
depth1: -G Depth=1
depth2: -G Depth=2
depth3: -G Depth=3
depth4: -G Depth=4

[files]
../rtl/common/tme_fifo.sv
tme_fv_fifo_dut.sv
tme_fv_fifo.sv
