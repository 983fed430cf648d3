+incdir+rtl/include
rtl/common/emp_fifo.v
rtl/common/emp_rr_arb.v
rtl/common/emp_ram_1r1w.v
rtl/units/emp_wr_pack.v
rtl/units/emp_wr_beatq.v
rtl/units/emp_wr_axi.v
rtl/units/emp_wr_jobs.v
rtl/units/emp_wr_room.v
rtl/units/emp_wr_rows.v
rtl/units/emp_wr_uroom.v
rtl/units/emp_wr.v
dv/checkers/emp_wr_chk.sv
dv/unit/wr/tb_wr.sv
