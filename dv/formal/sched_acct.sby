[tasks]
tags full
lines full
small_tags small
small_lines small

[options]
full: mode bmc
full: depth 8
small: mode prove
small: depth 2

[engines]
full: smtbmc bitwuzla
small: smtbmc yices

[script]
tags: read_slang -I rtl/include rtl/units/emp_sched_acct.v emp_sched_acct_fv.sv --top emp_sched_acct -G CNT_W=9 -G TOTAL=256 -G CTL_NEED=1
lines: read_slang -I rtl/include rtl/units/emp_sched_acct.v emp_sched_acct_fv.sv --top emp_sched_acct -G CNT_W=10 -G TOTAL=512 -G CTL_NEED=0
small_tags: read_slang -I rtl/include rtl/units/emp_sched_acct.v emp_sched_acct_fv.sv --top emp_sched_acct -G CNT_W=4 -G TOTAL=8 -G CTL_NEED=1 -G DOMAINS=2 -G DOMAIN_W=1 -G NEED_W=2
small_lines: read_slang -I rtl/include rtl/units/emp_sched_acct.v emp_sched_acct_fv.sv --top emp_sched_acct -G CNT_W=4 -G TOTAL=8 -G CTL_NEED=0 -G DOMAINS=2 -G DOMAIN_W=1 -G NEED_W=2
prep -top emp_sched_acct

[files]
rtl/units/emp_sched_acct.v ../../rtl/units/emp_sched_acct.v
full: rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
small: rtl/include/emp_defs.vh small/sched_defs.vh
emp_sched_acct_fv.sv
