# unused_inputs has no reader, so once it is removed both copies of emp_wr
# hold the same glue around the same seven submodules, kept as black boxes.
# The glue has no flops, so the proof is combinational.
read_slang -Irtl/include --top emp_wr --blackboxed-module emp_wr_pack --blackboxed-module emp_wr_beatq --blackboxed-module emp_wr_axi --blackboxed-module emp_wr_jobs --blackboxed-module emp_wr_room --blackboxed-module emp_wr_rows --blackboxed-module emp_wr_uroom rtl/common/emp_fifo.v rtl/common/emp_rr_arb.v ram_blackbox.v rtl/units/emp_wr_pack.v rtl/units/emp_wr_beatq.v rtl/units/emp_wr_axi.v rtl/units/emp_wr_jobs.v rtl/units/emp_wr_room.v rtl/units/emp_wr_rows.v rtl/units/emp_wr_uroom.v rtl/units/emp_wr.v
rename emp_wr gold
read_slang -Irtl/include --top emp_wr --blackboxed-module emp_wr_pack --blackboxed-module emp_wr_beatq --blackboxed-module emp_wr_axi --blackboxed-module emp_wr_jobs --blackboxed-module emp_wr_room --blackboxed-module emp_wr_rows --blackboxed-module emp_wr_uroom rtl/common/emp_fifo.v rtl/common/emp_rr_arb.v ram_blackbox.v rtl/units/emp_wr_pack.v rtl/units/emp_wr_beatq.v rtl/units/emp_wr_axi.v rtl/units/emp_wr_jobs.v rtl/units/emp_wr_room.v rtl/units/emp_wr_rows.v rtl/units/emp_wr_uroom.v gate.v
rename emp_wr gate
proc
select -assert-none gold/t:$dff gold/t:$adff gold/t:$dffe gold/t:$adffe
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
