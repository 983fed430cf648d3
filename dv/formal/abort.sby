[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/include rtl/units/emp_abort.v emp_abort_fv.sv --top emp_abort
prep -top emp_abort

[files]
rtl/units/emp_abort.v ../../rtl/units/emp_abort.v
rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
emp_abort_fv.sv
