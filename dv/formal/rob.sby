[tasks]
full
small
small_cover

[options]
full: mode bmc
full: depth 10
small: mode prove
small: depth 2
small_cover: mode cover
small_cover: depth 12

[engines]
small: smtbmc bitwuzla
~small: smtbmc yices

[script]
full: read_slang -I rtl/include rtl/units/emp_rob.v rtl/units/emp_rob_alloc.v rtl/units/emp_rob_lines.v rtl/units/emp_rob_release.v rtl/common/emp_fifo.v rtl/common/emp_rr_arb.v rtl/common/emp_ram_1r1w.v emp_rob_fv.sv --top emp_rob
~full: read_slang -I rtl/include rtl/units/emp_rob.v rtl/units/emp_rob_alloc.v rtl/units/emp_rob_lines.v rtl/units/emp_rob_release.v rtl/common/emp_fifo.v rtl/common/emp_rr_arb.v rtl/common/emp_ram_1r1w.v emp_rob_fv.sv emp_rob_lemmas_fv.sv --top emp_rob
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
~full: rtl/include/emp_defs.vh small/rob_defs.vh
emp_rob_fv.sv
~full: emp_rob_lemmas_fv.sv
