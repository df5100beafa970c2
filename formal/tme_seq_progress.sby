# Progress of the search lane sequencer of the small build: once tme_seq takes a CTU, it offers the
# CTU's done within budget + 5 * 4 + 8 + 40 counted cycles, that is the budget, four cycles for
# each of the five drain candidates, a tracker latency of 8 and an overhead of 40. This is below
# the budget + 5 * (32 + 4) + 8 + 40 of the cycle accounting. The proof assumes budgets of at most
# 16, which stop at the first candidate so that every unit drains, ranges of at most 4, the array
# and the end request always ready, trackers answering exactly 8 cycles after an evaluation, one
# CTU per run and a two-step program. It is bounded to 92 cycles, past the 73 + budget at which a
# late done would first fail, because pdr had not closed after two minutes and a budget of 40,
# which visits a candidate, took over five minutes to reach its bound.
[options]
mode bmc
depth 92

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_seq_dut.sv tme_fv_seq_check.sv tme_fv_seq.sv -G MaxBudget=16 -G Range=4 -G Drain=4 -G Latency=8 -G Overhead=40 --top tme_fv_seq --blackboxed-module tme_fv_seq_dut
delete =tme_fv_seq_dut
read_slang --ignore-assertions -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_seq_dut.sv --top tme_fv_seq_dut
setparam -unset Large tme_fv_seq/t:tme_fv_seq_dut
setparam -unset Cfg tme_fv_seq/t:tme_fv_seq_dut
hierarchy -top tme_fv_seq
prep -top tme_fv_seq
memory_map
opt_clean
setundef -undriven -anyseq

[files]
rtl ../rtl
tme_fv_seq_dut.sv
tme_fv_seq_check.sv
tme_fv_seq.sv
