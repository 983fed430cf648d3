// Test plan cover points, bound to the top level.
module emp_cover (
    clk,
    rst_n,
    dfetch_job_valid,
    idx_job_ready,
    dfetch_job_code,
    regs_q_abort,
    dfetch_job_busy,
    dfetch_fetch_grant,
    sched_claim,
    sched_dom_any,
    sched_line_in_max,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_split,
    rob_accept,
    rob_in_int8,
    rob_in_sb_two,
    rob_pick_valid,
    rob_pick_drop,
    rob_pick_is_row,
    rob_line_valid,
    deq_line_ready,
    rob_line_meta,
    rob_line_sb,
    deq_chunk_valid,
    red_chunk_ready,
    deq_chunk_meta,
    deq_chunk_index,
    deq_chunk_last,
    red_slot_claimed,
    wr_pack_valid,
    wr_pack_advance,
    wr_pack_kind,
    wr_pack_bf16,
    wr_take_cpl,
    log_dropped
);

  `include "emp_defs.vh"

  localparam FIN_SLOTS = 2;

  input logic clk;
  input logic rst_n;
  input logic dfetch_job_valid;
  input logic idx_job_ready;
  input logic [CODE_W-1:0] dfetch_job_code;
  input logic [NUM_QUEUES-1:0] regs_q_abort;
  input logic [NUM_JSLOTS-1:0] dfetch_job_busy;
  input logic [NUM_QUEUES-1:0] dfetch_fetch_grant;
  input logic sched_claim;
  input logic [NUM_DOMAINS-1:0] sched_dom_any;
  input logic [NUM_DOMAINS-1:0] sched_line_in_max;
  input logic sched_row_valid;
  input logic rob_row_ready;
  input logic [RM_W-1:0] sched_row_meta;
  input logic [ROW_LINES_W-1:0] sched_row_split;
  input logic rob_accept;
  input logic rob_in_int8;
  input logic rob_in_sb_two;
  input logic rob_pick_valid;
  input logic rob_pick_drop;
  input logic rob_pick_is_row;
  input logic rob_line_valid;
  input logic deq_line_ready;
  input logic [RM_W-1:0] rob_line_meta;
  input logic rob_line_sb;
  input logic deq_chunk_valid;
  input logic red_chunk_ready;
  input logic [RM_W-1:0] deq_chunk_meta;
  input logic [CHUNK_ID_W-1:0] deq_chunk_index;
  input logic deq_chunk_last;
  input logic [FIN_SLOTS-1:0] red_slot_claimed;
  input logic wr_pack_valid;
  input logic wr_pack_advance;
  input logic [KIND_W-1:0] wr_pack_kind;
  input logic wr_pack_bf16;
  input logic wr_take_cpl;
  input logic log_dropped;

  // Handshakes
  wire job_take = dfetch_job_valid && idx_job_ready;
  wire grant_take = sched_row_valid && rob_row_ready;
  wire line_take = rob_line_valid && deq_line_ready;
  wire chunk_take = deq_chunk_valid && red_chunk_ready;
  wire pack_take = wr_pack_valid && wr_pack_advance;

  wire [KIND_W-1:0] grant_kind = sched_row_meta[RM_KIND_LSB+:KIND_W];
  wire [ROW_LINES_W-1:0] grant_lines = sched_row_meta[RM_NLINES_LSB+:ROW_LINES_W];
  wire [KIND_W-1:0] line_kind = rob_line_meta[RM_KIND_LSB+:KIND_W];
  wire [FMT_W-1:0] line_fmt = rob_line_meta[RM_FMT_LSB+:FMT_W];
  wire [KIND_W-1:0] chunk_kind = deq_chunk_meta[RM_KIND_LSB+:KIND_W];
  wire [MODE_W-1:0] chunk_mode = deq_chunk_meta[RM_MODE_LSB+:MODE_W];

  wire line_row = line_take && (line_kind == KIND_ROW) && !rob_line_sb;
  wire chunk_row = chunk_take && (chunk_kind == KIND_ROW);
  wire one_chunk_row = chunk_row && (deq_chunk_index == '0) && deq_chunk_last;
  wire pack_data = pack_take && (wr_pack_kind != KIND_FAULT) && (wr_pack_kind != KIND_END);

  // Queues with all four job slots taken
  logic [NUM_QUEUES-1:0] queue_full;
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_full[q] = &dfetch_job_busy[q*JOBS_PER_QUEUE+:JOBS_PER_QUEUE];
    end
  end

  // Abort in the cycle in which the queue holds the descriptor fetch grant
  wire abort_desc_grant = |(regs_q_abort & dfetch_fetch_grant);

  // The abort_grant test reads this count and fails if its sweep never reached the grant cycle
  longint unsigned abort_desc_grant_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_desc_grant_count <= 0;
    else if (abort_desc_grant) abort_desc_grant_count <= abort_desc_grant_count + 1;
  end

  // Descriptor errors
  c_desc_read:    cover property (@(posedge clk) disable iff (!rst_n) job_take && (dfetch_job_code == CODE_DESC_READ));
  c_bad_slot:     cover property (@(posedge clk) disable iff (!rst_n) job_take && (dfetch_job_code == CODE_BAD_SLOT));
  c_bad_field:    cover property (@(posedge clk) disable iff (!rst_n) job_take && (dfetch_job_code == CODE_BAD_FIELD));
  c_bad_align:    cover property (@(posedge clk) disable iff (!rst_n) job_take && (dfetch_job_code == CODE_BAD_ALIGN));
  c_bad_range:    cover property (@(posedge clk) disable iff (!rst_n) job_take && (dfetch_job_code == CODE_BAD_RANGE));
  c_bad_count:    cover property (@(posedge clk) disable iff (!rst_n) job_take && (dfetch_job_code == CODE_BAD_COUNT));

  // Abort and scheduling
  c_abort_four_jobs: cover property (@(posedge clk) disable iff (!rst_n) |(regs_q_abort & queue_full));
  c_abort_desc_grant: cover property (@(posedge clk) disable iff (!rst_n) abort_desc_grant);
  c_domain_line_max: cover property (@(posedge clk) disable iff (!rst_n) |(sched_dom_any & ~sched_line_in_max));
  c_pool_short_claim: cover property (@(posedge clk) disable iff (!rst_n) sched_claim);

  // Reorder buffer
  c_row_split_4k:  cover property (@(posedge clk) disable iff (!rst_n)
                                   grant_take && (grant_kind == KIND_ROW) && (sched_row_split < grant_lines));
  c_int8_sb_split: cover property (@(posedge clk) disable iff (!rst_n) rob_accept && rob_in_int8 && rob_in_sb_two);
  c_row_dropped:   cover property (@(posedge clk) disable iff (!rst_n) rob_pick_valid && rob_pick_drop && rob_pick_is_row);
  c_fault_out:     cover property (@(posedge clk) disable iff (!rst_n) line_take && (line_kind == KIND_FAULT));

  // Table formats
  c_fmt_fp32:      cover property (@(posedge clk) disable iff (!rst_n) line_row && (line_fmt == FMT_FP32));
  c_fmt_fp16:      cover property (@(posedge clk) disable iff (!rst_n) line_row && (line_fmt == FMT_FP16));
  c_fmt_bf16:      cover property (@(posedge clk) disable iff (!rst_n) line_row && (line_fmt == FMT_BF16));
  c_fmt_int8:      cover property (@(posedge clk) disable iff (!rst_n) line_row && (line_fmt == FMT_INT8));

  // Reduction input
  c_empty_bag:     cover property (@(posedge clk) disable iff (!rst_n) chunk_take && (chunk_kind == KIND_EMPTY));
  c_zero_row:      cover property (@(posedge clk) disable iff (!rst_n) chunk_take && (chunk_kind == KIND_ZERO));
  c_mode_sum:      cover property (@(posedge clk) disable iff (!rst_n) chunk_row && (chunk_mode == MODE_SUM));
  c_mode_wsum:     cover property (@(posedge clk) disable iff (!rst_n) chunk_row && (chunk_mode == MODE_WSUM));
  c_mode_mean:     cover property (@(posedge clk) disable iff (!rst_n) chunk_row && (chunk_mode == MODE_MEAN));
  c_mode_max:      cover property (@(posedge clk) disable iff (!rst_n) chunk_row && (chunk_mode == MODE_MAX));
  c_one_chunk_rows: cover property (@(posedge clk) disable iff (!rst_n) one_chunk_row && $past(one_chunk_row));
  c_finisher_full: cover property (@(posedge clk) disable iff (!rst_n) &red_slot_claimed);

  // Writer and log
  c_out_fp32:      cover property (@(posedge clk) disable iff (!rst_n) pack_data && !wr_pack_bf16);
  c_out_bf16:      cover property (@(posedge clk) disable iff (!rst_n) pack_data && wr_pack_bf16);
  c_cpl_write:     cover property (@(posedge clk) disable iff (!rst_n) wr_take_cpl);
  c_log_overflow:  cover property (@(posedge clk) disable iff (!rst_n) log_dropped);
  c_inval_again:   cover property (@(posedge clk) disable iff (!rst_n) u_regs.offer_done && |(u_regs.inval_again & u_regs.offer_hot));

endmodule

bind emp_top emp_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .dfetch_job_valid (dfetch_job_valid),
    .idx_job_ready    (idx_job_ready),
    .dfetch_job_code  (dfetch_job_code),
    .regs_q_abort     (regs_q_abort),
    .dfetch_job_busy  (u_dfetch.job_busy),
    .dfetch_fetch_grant(u_dfetch.fetch_grant),
    .sched_claim      (u_sched.claim),
    .sched_dom_any    (u_sched.cand_valid),
    .sched_line_in_max(u_sched.line_in_max),
    .sched_row_valid  (sched_row_valid),
    .rob_row_ready    (rob_row_ready),
    .sched_row_meta   (sched_row_meta),
    .sched_row_split  (sched_row_split),
    .rob_accept       (u_rob.u_alloc.accept),
    .rob_in_int8      (u_rob.u_alloc.in_int8),
    .rob_in_sb_two    (u_rob.u_alloc.in_sb_two),
    .rob_pick_valid   (u_rob.u_release.pick_valid_s1),
    .rob_pick_drop    (u_rob.u_release.pick_drop),
    .rob_pick_is_row  (u_rob.u_release.pick_is_row),
    .rob_line_valid   (rob_line_valid),
    .deq_line_ready   (deq_line_ready),
    .rob_line_meta    (rob_line_meta),
    .rob_line_sb      (rob_line_sb),
    .deq_chunk_valid  (deq_chunk_valid),
    .red_chunk_ready  (red_chunk_ready),
    .deq_chunk_meta   (deq_chunk_meta),
    .deq_chunk_index  (deq_chunk_index),
    .deq_chunk_last   (deq_chunk_last),
    .red_slot_claimed (u_red.slot_claimed),
    .wr_pack_valid    (u_wr.u_pack.valid_s1),
    .wr_pack_advance  (u_wr.u_pack.advance_s1),
    .wr_pack_kind     (u_wr.u_pack.kind_s1),
    .wr_pack_bf16     (u_wr.u_pack.bf16_s1),
    .wr_take_cpl      (u_wr.u_axi.take_cpl),
    .log_dropped      (u_regs.u_log.dropped)
);
