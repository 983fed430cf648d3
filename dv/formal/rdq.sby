[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/units/emp_rdq.v emp_rdq_fv.sv --top emp_rdq
prep -top emp_rdq

[files]
rtl/units/emp_rdq.v ../../rtl/units/emp_rdq.v
rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
emp_rdq_fv.sv
