+incdir+rtl/include
rtl/common/emp_fifo.v
rtl/common/emp_rr_arb.v
rtl/common/emp_rst_sync.v
rtl/common/emp_ram_1rw.v
rtl/common/emp_ram_1r1w.v
rtl/common/emp_fp32_add.v
rtl/common/emp_fp32_mul.v
rtl/common/emp_i8f32_mul.v
rtl/common/emp_fp32_recip.v
rtl/common/emp_fp32_sqrt.v
rtl/common/emp_fp32_rcp.v
rtl/units/emp_regs_log.v
rtl/units/emp_regs_apb.v
rtl/units/emp_regs.v
rtl/units/emp_abort.v
rtl/units/emp_dfetch_check.v
rtl/units/emp_dfetch.v
rtl/units/emp_sched.v
rtl/units/emp_sched_acct.v
rtl/units/emp_sched_ctl.v
rtl/units/emp_sched_cand.v
rtl/units/emp_sched_upd.v
rtl/units/emp_idx.v
rtl/units/emp_idx_buf.v
rtl/units/emp_idx_walk.v
rtl/units/emp_idx_split.v
rtl/units/emp_idx_setup.v
rtl/units/emp_idx_fetch.v
rtl/units/emp_idx_fill.v
rtl/units/emp_idx_out.v
rtl/units/emp_rdq.v
rtl/units/emp_rob_alloc.v
rtl/units/emp_rob_lines.v
rtl/units/emp_rob_release.v
rtl/units/emp_rob.v
rtl/units/emp_cache_queue.v
rtl/units/emp_cache_lookup.v
rtl/units/emp_cache_mshr.v
rtl/units/emp_cache_outq.v
rtl/units/emp_cache_sweep.v
rtl/units/emp_cache.v
rtl/units/emp_deq.v
rtl/units/emp_red.v
rtl/units/emp_red_lanes.v
rtl/units/emp_red_fin.v
rtl/units/emp_red_max.v
rtl/units/emp_upd_fifo.v
rtl/units/emp_upd_grad.v
rtl/units/emp_upd_scalar.v
rtl/units/emp_upd_lanes.v
rtl/units/emp_upd.v
rtl/units/emp_wr.v
rtl/units/emp_wr_pack.v
rtl/units/emp_wr_beatq.v
rtl/units/emp_wr_axi.v
rtl/units/emp_wr_jobs.v
rtl/units/emp_wr_room.v
rtl/units/emp_wr_rows.v
rtl/units/emp_wr_uroom.v
rtl/top/emp_top.v
