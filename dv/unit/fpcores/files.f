+incdir+rtl/include
rtl/common/emp_fp32_add.v
rtl/common/emp_fp32_mul.v
rtl/common/emp_i8f32_mul.v
rtl/common/emp_fp32_recip.v
rtl/common/emp_fp32_sqrt.v
rtl/common/emp_fp32_rcp.v
dv/unit/fpcores/tb_fpcores.sv
