[options]
mode bmc
depth 9

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/units/emp_rob.v rtl/units/emp_rob_alloc.v rtl/units/emp_rob_lines.v rtl/units/emp_rob_release.v rtl/common/emp_fifo.v rtl/common/emp_rr_arb.v rtl/common/emp_ram_1r1w.v emp_rob_fv.sv --top emp_rob
prep -top emp_rob

[files]
rtl/units/emp_rob.v ../../rtl/units/emp_rob.v
rtl/units/emp_rob_alloc.v ../../rtl/units/emp_rob_alloc.v
rtl/units/emp_rob_lines.v ../../rtl/units/emp_rob_lines.v
rtl/units/emp_rob_release.v ../../rtl/units/emp_rob_release.v
rtl/common/emp_fifo.v ../../rtl/common/emp_fifo.v
rtl/common/emp_rr_arb.v ../../rtl/common/emp_rr_arb.v
rtl/common/emp_ram_1r1w.v ../../rtl/common/emp_ram_1r1w.v
rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
emp_rob_fv.sv
