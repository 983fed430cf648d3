+incdir+rtl/include
rtl/units/emp_abort.v
dv/checkers/emp_abort_chk.sv
dv/unit/abort/tb_abort.sv
