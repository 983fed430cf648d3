# Induction step: matched signals equal for two cycles stay equal. Cells that
# are alike in both copies are merged first, so only the allowed masks are
# left to prove.
read_slang -Irtl/include --top emp_sched rtl/common/emp_fifo.v rtl/common/emp_rr_arb.v rtl/units/emp_sched_acct.v rtl/units/emp_sched.v
rename emp_sched gold
read_slang -Irtl/include --top emp_sched rtl/common/emp_fifo.v rtl/common/emp_rr_arb.v rtl/units/emp_sched_acct.v gate.v
rename emp_sched gate
flatten gold gate
memory_map
opt_clean
async2sync
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
opt_merge
opt_clean
equiv_induct -seq 2
equiv_status -assert
