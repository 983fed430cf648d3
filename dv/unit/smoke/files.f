+incdir+rtl/include
rtl/common/emp_fifo.v
dv/unit/smoke/tb_smoke.sv
