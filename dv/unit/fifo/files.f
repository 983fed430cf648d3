+incdir+rtl/include
rtl/common/emp_fifo.v
dv/checkers/emp_common_chk.sv
dv/unit/fifo/tb_fifo.sv
