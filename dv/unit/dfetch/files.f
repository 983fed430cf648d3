+incdir+rtl/include
rtl/common/emp_rr_arb.v
rtl/common/emp_ram_1r1w.v
rtl/units/emp_dfetch_check.v
rtl/units/emp_dfetch.v
dv/checkers/emp_common_chk.sv
dv/checkers/emp_dfetch_chk.sv
dv/unit/dfetch/tb_dfetch.sv
