[tasks]
tags
lines

[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
tags: read_slang -I rtl/include rtl/units/emp_sched_acct.v emp_sched_acct_fv.sv --top emp_sched_acct -G CNT_W=9 -G TOTAL=256 -G CTL_NEED=1
lines: read_slang -I rtl/include rtl/units/emp_sched_acct.v emp_sched_acct_fv.sv --top emp_sched_acct -G CNT_W=10 -G TOTAL=512 -G CTL_NEED=0
prep -top emp_sched_acct

[files]
rtl/units/emp_sched_acct.v ../../rtl/units/emp_sched_acct.v
rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
emp_sched_acct_fv.sv
