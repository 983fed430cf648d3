+incdir+rtl/include
rtl/common/emp_fifo.v
rtl/common/emp_rr_arb.v
rtl/units/emp_regs_log.v
rtl/units/emp_regs_apb.v
rtl/units/emp_regs.v
dv/checkers/emp_common_chk.sv
dv/checkers/emp_regs_chk.sv
dv/unit/regs/tb_regs.sv
