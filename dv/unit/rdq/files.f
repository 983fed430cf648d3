+incdir+rtl/include
rtl/units/emp_rdq.v
dv/checkers/emp_rdq_chk.sv
dv/unit/rdq/tb_rdq.sv
