[tasks]
full
small
small_cover small

[options]
full: mode bmc
full: depth 10
small: mode bmc
small: depth 12
small_cover: mode cover
small_cover: depth 12

[engines]
smtbmc yices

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
full: rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
small: rtl/include/emp_defs.vh small/rob_defs.vh
emp_rob_fv.sv
