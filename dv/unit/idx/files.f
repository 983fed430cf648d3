+incdir+rtl/include
rtl/common/emp_rr_arb.v
rtl/common/emp_ram_1r1w.v
rtl/common/emp_fp32_recip.v
rtl/units/emp_idx_buf.v
rtl/units/emp_idx_walk.v
rtl/units/emp_idx_split.v
rtl/units/emp_idx_setup.v
rtl/units/emp_idx_fetch.v
rtl/units/emp_idx_fill.v
rtl/units/emp_idx_out.v
rtl/units/emp_idx.v
dv/checkers/emp_reset_chk.sv
dv/checkers/emp_idx_chk.sv
dv/checkers/emp_idx_buf_chk.sv
dv/checkers/emp_idx_out_chk.sv
dv/unit/idx/tb_idx.sv
