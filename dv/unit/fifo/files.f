+incdir+rtl/include
rtl/common/emp_fifo.v
rtl/common/emp_rst_sync.v
dv/checkers/emp_common_chk.sv
dv/unit/fifo/tb_fifo.sv
