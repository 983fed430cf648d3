[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl/include rtl/units/emp_sched.v rtl/units/emp_sched_acct.v rtl/units/emp_sched_ctl.v rtl/units/emp_sched_cand.v rtl/units/emp_sched_upd.v rtl/common/emp_fifo.v emp_sched_fv.sv --top emp_sched
prep -top emp_sched

[files]
rtl/units/emp_sched.v ../../rtl/units/emp_sched.v
rtl/units/emp_sched_acct.v ../../rtl/units/emp_sched_acct.v
rtl/units/emp_sched_ctl.v ../../rtl/units/emp_sched_ctl.v
rtl/units/emp_sched_cand.v ../../rtl/units/emp_sched_cand.v
rtl/units/emp_sched_upd.v ../../rtl/units/emp_sched_upd.v
rtl/common/emp_fifo.v ../../rtl/common/emp_fifo.v
rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
emp_sched_fv.sv
