[tasks]
small
small_cover

[options]
small: mode prove
small_cover: mode cover
small_cover: depth 16

[engines]
small: abc pdr
small_cover: smtbmc yices

[script]
read_slang -I rtl/include rtl/units/emp_sched_upd.v emp_sched_upd_fv.sv --top emp_sched_upd
prep -top emp_sched_upd

[files]
rtl/units/emp_sched_upd.v ../../rtl/units/emp_sched_upd.v
rtl/include/emp_defs.vh small/sched_upd_defs.vh
emp_sched_upd_fv.sv
