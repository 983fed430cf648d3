+incdir+rtl/include
rtl/common/emp_rr_arb.v
rtl/common/emp_ram_1rw.v
rtl/common/emp_ram_1r1w.v
rtl/units/emp_cache_queue.v
rtl/units/emp_cache_lookup.v
rtl/units/emp_cache_mshr.v
rtl/units/emp_cache_outq.v
rtl/units/emp_cache_sweep.v
rtl/units/emp_cache.v
dv/checkers/emp_common_chk.sv
dv/checkers/emp_cache_chk.sv
dv/unit/cache/arb_hold_chk.sv
dv/unit/cache/tb_cache.sv
