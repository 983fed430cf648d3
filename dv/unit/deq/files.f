+incdir+rtl/include
rtl/common/emp_fp32_mul.v
rtl/common/emp_i8f32_mul.v
rtl/common/emp_fp32_add.v
rtl/common/emp_ram_1r1w.v
rtl/units/emp_deq.v
dv/checkers/emp_reset_chk.sv
dv/checkers/emp_deq_chk.sv
dv/unit/deq/tb_deq.sv
