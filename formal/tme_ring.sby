# tme_win_ring of the small build cut to four slots and three H slots (one strip either side,
# pictures of up to six CTU columns and four rows, and any tile of them), with its RAMs cut away.
# The refinement task is bounded to 12 cycles and the search task to 11, because pdr had not
# closed either of them after ten minutes.
[tasks]
refine
search

[options]
mode bmc
refine: depth 12
search: depth 11

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_pkg.sv tme_fv_ring_dut.sv tme_fv_ring_check.sv tme_fv_ring.sv -f checks.f -f slots.f --top tme_fv_ring --blackboxed-module tme_fv_ring_dut
delete =tme_fv_ring_dut
read_slang --ignore-assertions -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_pkg.sv tme_fv_ring_dut.sv -f slots.f --top tme_fv_ring_dut --blackboxed-module tme_ram_sp
cutpoint -blackbox
setparam -unset Large tme_fv_ring/t:tme_fv_ring_dut
setparam -unset FullSlots tme_fv_ring/t:tme_fv_ring_dut
setparam -unset HSlots tme_fv_ring/t:tme_fv_ring_dut
setparam -unset Cfg tme_fv_ring/t:tme_fv_ring_dut
setparam -unset SlotBits tme_fv_ring/t:tme_fv_ring_dut
setparam -unset HSlotBits tme_fv_ring/t:tme_fv_ring_dut
setparam -unset RowBits tme_fv_ring/t:tme_fv_ring_dut
setparam -unset SlotRange tme_fv_ring/t:tme_fv_ring_dut
setparam -unset HSlotRange tme_fv_ring/t:tme_fv_ring_dut
setparam -unset Slots tme_fv_ring/t:tme_fv_ring_dut
setparam -unset Banks tme_fv_ring/t:tme_fv_ring_dut
setparam -unset BankRowBits tme_fv_ring/t:tme_fv_ring_dut
hierarchy -top tme_fv_ring
prep -top tme_fv_ring
memory_map
opt_clean
setundef -undriven -anyseq

[file slots.f]
-G FullSlots=4 -G HSlots=3

[file checks.f]
refine: -G CheckSearch=0
search: -G CheckRefine=0

[files]
rtl ../rtl
tme_fv_pkg.sv
tme_fv_ring_dut.sv
tme_fv_ring_check.sv
tme_fv_ring.sv
