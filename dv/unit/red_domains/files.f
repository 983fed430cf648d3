+incdir+rtl/include
rtl/common/emp_fifo.v
rtl/common/emp_ram_1r1w.v
rtl/common/emp_fp32_add.v
rtl/common/emp_fp32_mul.v
rtl/units/emp_red_max.v
rtl/units/emp_red_lanes.v
rtl/units/emp_red_fin.v
rtl/units/emp_red.v
dv/checkers/emp_reset_chk.sv
dv/checkers/emp_red_chk.sv
dv/checkers/emp_red_fin_chk.sv
dv/unit/red/tb_red.sv
dv/unit/red_domains/tb_red_domains.sv
