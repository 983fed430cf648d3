[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include rtl/units/emp_cache.v rtl/units/emp_cache_lookup.v rtl/units/emp_cache_mshr.v rtl/units/emp_cache_outq.v rtl/units/emp_cache_sweep.v rtl/units/emp_cache_queue.v rtl/common/emp_rr_arb.v rtl/common/emp_ram_1r1w.v rtl/common/emp_ram_1rw.v emp_cache_fv.sv --top emp_cache
prep -top emp_cache

[files]
rtl/units/emp_cache.v ../../rtl/units/emp_cache.v
rtl/units/emp_cache_lookup.v ../../rtl/units/emp_cache_lookup.v
rtl/units/emp_cache_mshr.v ../../rtl/units/emp_cache_mshr.v
rtl/units/emp_cache_outq.v ../../rtl/units/emp_cache_outq.v
rtl/units/emp_cache_sweep.v ../../rtl/units/emp_cache_sweep.v
rtl/units/emp_cache_queue.v ../../rtl/units/emp_cache_queue.v
rtl/common/emp_rr_arb.v ../../rtl/common/emp_rr_arb.v
rtl/common/emp_ram_1r1w.v ../../rtl/common/emp_ram_1r1w.v
rtl/common/emp_ram_1rw.v ../../rtl/common/emp_ram_1rw.v
rtl/include/emp_defs.vh small/cache_defs.vh
emp_cache_fv.sv
