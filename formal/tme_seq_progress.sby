# Progress of the search lane sequencer of the small build: once tme_seq takes a CTU, it offers the
# CTU's done within budget + 5 * 4 + 8 + 40 counted cycles, that is the budget, four cycles for
# each of the five drain candidates, a tracker latency of 8 and an overhead of 40. This is below
# the budget + 5 * (32 + 4) + 8 + 40 of the cycle accounting. Both tasks assume ranges of at most
# 4, the array and the end request always ready, trackers answering exactly 8 cycles after an
# evaluation, one CTU per run and a two-step program.
#
# The first task leaves the timing of reset, the job start, the fetch and the start handshake
# free, and takes budgets of at most 16, which stop at the first candidate so that every unit
# drains. It is bounded to 92 cycles, past the 73 + budget at which a late done would first fail,
# because pdr had not closed after two minutes.
#
# The visit task takes budgets of up to 128, at which a lane evaluates candidates before it stops.
# We fix the reset, the job start in the next cycle and the fetch and take in the cycle after, so
# that only the job, the predictors and the start points are left to the prover. With the timing
# free, a budget of 40 took over five minutes to reach its bound. It is bounded to 208 cycles,
# past the 74 + budget at which a late done would first fail.
[tasks]
first
visit

[options]
mode bmc
first: depth 92
visit: depth 208

[engines]
abc bmc3

[script]
read_slang -D FORMAL -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_seq_dut.sv tme_fv_seq_check.sv tme_fv_seq.sv -f limits.f -G Range=4 -G Drain=4 -G Latency=8 -G Overhead=40 --top tme_fv_seq --blackboxed-module tme_fv_seq_dut
delete =tme_fv_seq_dut
read_slang --ignore-assertions -f rtl/macros_sim.f -f rtl/tme_small.f tme_fv_seq_dut.sv --top tme_fv_seq_dut
setparam -unset Large tme_fv_seq/t:tme_fv_seq_dut
setparam -unset Cfg tme_fv_seq/t:tme_fv_seq_dut
hierarchy -top tme_fv_seq
prep -top tme_fv_seq
memory_map
opt_clean
setundef -undriven -anyseq

[file limits.f]
first: -G MaxBudget=16
visit: -G MaxBudget=128 -G Fixed=1

[files]
rtl ../rtl
tme_fv_seq_dut.sv
tme_fv_seq_check.sv
tme_fv_seq.sv
