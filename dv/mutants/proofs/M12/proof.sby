# Base case: every matched signal is equal for the first two cycles after
# reset. hold_queue is only read through allowed while hold_valid is set, and
# it is loaded whenever hold_valid is.
[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
read_slang -Iinc --top emp_sched emp_fifo.v emp_rr_arb.v emp_sched_acct.v emp_sched.v
rename emp_sched gold
read_slang -Iinc --top emp_sched emp_fifo.v emp_rr_arb.v emp_sched_acct.v gate.v
rename emp_sched gate
flatten gold gate
memory_map
opt_clean
equiv_make -make_assert -blacklist blacklist gold gate equiv
read_verilog -sv miter.sv
hierarchy -top miter
proc
flatten
setundef -undriven -anyseq
setundef -zero -init
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/common/emp_fifo.v
rtl/common/emp_rr_arb.v
rtl/units/emp_sched_acct.v
rtl/units/emp_sched.v
gate.v
miter.sv
blacklist
