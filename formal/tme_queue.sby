# tme_regs_queue at depths 1 to 4 with a two-bit entry, pushes into a full queue and pops of an
# empty one included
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
read_slang -D FORMAL tme_pkg.sv tme_fifo.sv tme_regs_queue.sv tme_fv_queue_dut.sv tme_fv_queue_check.sv tme_fv_queue.sv -f depth.f --top tme_fv_queue --blackboxed-module tme_fv_queue_dut
delete =tme_fv_queue_dut
read_slang --ignore-assertions tme_pkg.sv tme_fifo.sv tme_regs_queue.sv tme_fv_queue_dut.sv -f depth.f --top tme_fv_queue_dut
setparam -unset Depth tme_fv_queue/t:tme_fv_queue_dut
setparam -unset Width tme_fv_queue/t:tme_fv_queue_dut
setparam -unset CountBits tme_fv_queue/t:tme_fv_queue_dut
hierarchy -top tme_fv_queue
prep -top tme_fv_queue
memory_map
setundef -undriven -anyseq

[file depth.f]
depth1: -G Depth=1
depth2: -G Depth=2
depth3: -G Depth=3
depth4: -G Depth=4

[files]
../rtl/tme_pkg.sv
../rtl/common/tme_fifo.sv
../rtl/tme_regs_queue.sv
tme_fv_queue_dut.sv
tme_fv_queue_check.sv
tme_fv_queue.sv
