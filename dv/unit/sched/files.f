+incdir+rtl/include
rtl/common/emp_fifo.v
rtl/units/emp_sched_acct.v
rtl/units/emp_sched_ctl.v
rtl/units/emp_sched_cand.v
rtl/units/emp_sched_upd.v
rtl/units/emp_sched.v
dv/checkers/emp_common_chk.sv
dv/checkers/emp_sched_chk.sv
dv/checkers/emp_sched_upd_chk.sv
dv/unit/sched/tb_sched.sv
