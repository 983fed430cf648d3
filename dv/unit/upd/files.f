+incdir+rtl/include
rtl/common/emp_ram_1r1w.v
rtl/common/emp_fp32_add.v
rtl/common/emp_fp32_mul.v
rtl/common/emp_fp32_recip.v
rtl/common/emp_fp32_sqrt.v
rtl/common/emp_fp32_rcp.v
rtl/units/emp_upd_fifo.v
rtl/units/emp_upd_grad.v
rtl/units/emp_upd_scalar.v
rtl/units/emp_upd_lanes.v
rtl/units/emp_upd.v
dv/checkers/emp_reset_chk.sv
dv/checkers/emp_upd_chk.sv
dv/unit/upd/tb_upd.sv
dv/unit/upd/upd_ref.c
