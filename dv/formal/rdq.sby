[tasks]
full
small
small_cover small

[options]
full: mode bmc
full: depth 11
small: mode prove
small: depth 2
small_cover: mode cover
small_cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/units/emp_rdq.v emp_rdq_fv.sv --top emp_rdq
prep -top emp_rdq
# Registers in place of memories make the induction about twice as fast
small: memory_map
small: opt_clean

[files]
rtl/units/emp_rdq.v ../../rtl/units/emp_rdq.v
full: rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
small: rtl/include/emp_defs.vh small/emp_defs.vh
emp_rdq_fv.sv
