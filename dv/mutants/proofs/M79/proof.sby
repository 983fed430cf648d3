# Base case of proof.ys
[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang -Iinc --top emp_wr --blackboxed-module emp_wr_pack --blackboxed-module emp_wr_beatq --blackboxed-module emp_wr_axi --blackboxed-module emp_wr_jobs --blackboxed-module emp_wr_room --blackboxed-module emp_wr_rows --blackboxed-module emp_wr_uroom emp_fifo.v emp_rr_arb.v ram_blackbox.v emp_wr_pack.v emp_wr_beatq.v emp_wr_axi.v emp_wr_jobs.v emp_wr_room.v emp_wr_rows.v emp_wr_uroom.v emp_wr.v
rename emp_wr gold
read_slang -Iinc --top emp_wr --blackboxed-module emp_wr_pack --blackboxed-module emp_wr_beatq --blackboxed-module emp_wr_axi --blackboxed-module emp_wr_jobs --blackboxed-module emp_wr_room --blackboxed-module emp_wr_rows --blackboxed-module emp_wr_uroom emp_fifo.v emp_rr_arb.v ram_blackbox.v emp_wr_pack.v emp_wr_beatq.v emp_wr_axi.v emp_wr_jobs.v emp_wr_room.v emp_wr_rows.v emp_wr_uroom.v gate.v
rename emp_wr gate
proc
opt_clean
equiv_make -make_assert gold gate equiv
delete equiv/t:emp_wr_*
read_verilog -sv miter.sv
hierarchy -top miter
proc
flatten
setundef -undriven -anyseq
setundef -zero -init
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/common/emp_fifo.v
rtl/common/emp_rr_arb.v
rtl/units/emp_wr_pack.v
rtl/units/emp_wr_beatq.v
rtl/units/emp_wr_axi.v
rtl/units/emp_wr_jobs.v
rtl/units/emp_wr_room.v
rtl/units/emp_wr_rows.v
rtl/units/emp_wr_uroom.v
rtl/units/emp_wr.v
ram_blackbox.v
gate.v
miter.sv
