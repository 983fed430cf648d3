+incdir+rtl/include
rtl/common/emp_fifo.v
rtl/common/emp_rr_arb.v
rtl/common/emp_ram_1r1w.v
rtl/units/emp_rob_alloc.v
rtl/units/emp_rob_lines.v
rtl/units/emp_rob_release.v
rtl/units/emp_rob.v
dv/checkers/emp_common_chk.sv
dv/checkers/emp_rob_chk.sv
dv/unit/rob/tb_rob.sv
