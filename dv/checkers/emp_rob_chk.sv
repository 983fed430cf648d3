// Handshake and line accounting checks for emp_rob.
module emp_rob_chk (
    clk,
    rst_n,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_split,
    rob_burst_valid,
    rdq_burst_ready,
    rob_burst_domain,
    rob_burst_addr,
    rob_burst_beats,
    rob_line_valid,
    deq_line_ready,
    rob_line_data,
    rob_line_meta,
    rob_line_first,
    rob_line_last,
    rob_line_sb,
    rob_line_free_valid,
    rob_stop_valid,
    free_count,
    alloc_step,
    alloc_line,
    alloc_at_first,
    free_push,
    free_push_line,
    sel_fire,
    sel_domain,
    sel_line
);

  `include "emp_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sched_row_valid;
  input logic rob_row_ready;
  input logic [RM_W-1:0] sched_row_meta;
  input logic [ROW_LINES_W-1:0] sched_row_split;
  input logic rob_burst_valid;
  input logic rdq_burst_ready;
  input logic [DOMAIN_W-1:0] rob_burst_domain;
  input logic [ADDR_W-1:0] rob_burst_addr;
  input logic [BURST_BEATS_W-1:0] rob_burst_beats;
  input logic rob_line_valid;
  input logic deq_line_ready;
  input logic [LINE_BITS-1:0] rob_line_data;
  input logic [RM_W-1:0] rob_line_meta;
  input logic rob_line_first;
  input logic rob_line_last;
  input logic rob_line_sb;
  input logic rob_line_free_valid;
  input logic rob_stop_valid;
  input logic [LINE_CNT_W-1:0] free_count;
  input logic alloc_step;
  input logic [LINE_ID_W-1:0] alloc_line;
  input logic alloc_at_first;
  input logic free_push;
  input logic [LINE_ID_W-1:0] free_push_line;
  input logic sel_fire;
  input logic [DOMAIN_W-1:0] sel_domain;
  input logic [LINE_ID_W-1:0] sel_line;

  logic [KIND_W-1:0] in_kind;
  logic [KIND_W-1:0] out_kind;
  logic [ROW_LINES_W-1:0] in_nlines;
  logic [LINE_CNT_W:0] held;

  assign in_kind   = sched_row_meta[RM_KIND_LSB +: KIND_W];
  assign out_kind  = rob_line_meta[RM_KIND_LSB +: KIND_W];
  assign in_nlines = sched_row_meta[RM_NLINES_LSB +: ROW_LINES_W];

  // Granted items are well formed and hold while waiting
  a_item_kind:   assert property (@(posedge clk) disable iff (!rst_n)
                                  sched_row_valid |-> in_kind <= KIND_END);
  a_item_lines:  assert property (@(posedge clk) disable iff (!rst_n)
                                  (sched_row_valid && in_kind == KIND_ROW) |->
                                  (in_nlines >= 1 && in_nlines <= MAX_ROW_LINES &&
                                   sched_row_split >= 1 && sched_row_split <= in_nlines));
  a_item_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                  (sched_row_valid && !rob_row_ready) |=>
                                  (sched_row_valid && $stable(sched_row_meta) && $stable(sched_row_split)));

  // Bursts
  a_burst_hold:  assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_burst_valid && !rdq_burst_ready) |=>
                                  (rob_burst_valid && $stable({rob_burst_domain, rob_burst_addr, rob_burst_beats})));
  a_burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
                                  rob_burst_valid |-> (rob_burst_addr[LINE_OFS_W-1:0] == '0 &&
                                  rob_burst_beats >= 1 && rob_burst_beats <= MAX_ROW_LINES));
  a_burst_page:  assert property (@(posedge clk) disable iff (!rst_n)
                                  rob_burst_valid |-> (int'(rob_burst_addr[PAGE_OFS_W-1:LINE_OFS_W]) + int'(rob_burst_beats) <= (1 << (PAGE_OFS_W - LINE_OFS_W))));

  // Released lines
  a_line_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_line_valid && !deq_line_ready) |=>
                                  (rob_line_valid && $stable({rob_line_data, rob_line_meta, rob_line_first,
                                                              rob_line_last, rob_line_sb})));
  a_line_sb:     assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_line_valid && rob_line_sb) |-> (!rob_line_first && !rob_line_last &&
                                                                       out_kind == KIND_ROW));
  a_line_marker: assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_line_valid && out_kind != KIND_ROW) |-> (rob_line_first && rob_line_last));

  // Every line is either free or held by an item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= held + alloc_step - free_push;
  end

  a_lines_kept:  assert property (@(posedge clk) disable iff (!rst_n) (held + free_count) == ROB_LINES);
  a_free_range:  assert property (@(posedge clk) disable iff (!rst_n) free_count <= ROB_LINES);

  // A line is taken only from the free list and freed only while held
  logic [ROB_LINES-1:0] held_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_line <= '0;
    end else begin
      if (free_push) held_line[free_push_line] <= 1'b0;
      if (alloc_step) held_line[alloc_line] <= 1'b1;
    end
  end

  a_alloc_free_line: assert property (@(posedge clk) disable iff (!rst_n)
                                      alloc_step |-> !held_line[alloc_line]);
  a_free_held_line:  assert property (@(posedge clk) disable iff (!rst_n)
                                      free_push |-> held_line[free_push_line]);

  // Items of a domain are released in grant order
  logic [7:0] grant_seq [NUM_DOMAINS];
  logic [7:0] leave_seq [NUM_DOMAINS];
  logic [7:0] alloc_seq;
  logic [7:0] line_seq  [ROB_LINES];
  logic [DOMAIN_W-1:0] in_domain;
  logic [7:0] sel_seq;
  logic [7:0] sel_expect;

  assign in_domain  = sched_row_meta[RM_DOMAIN_LSB +: DOMAIN_W];
  assign sel_seq    = line_seq[sel_line];
  assign sel_expect = leave_seq[sel_domain];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_seq <= '{default: '0};
      leave_seq <= '{default: '0};
    end else begin
      if (sched_row_valid && rob_row_ready) grant_seq[in_domain] <= grant_seq[in_domain] + 8'd1;
      if (sel_fire) leave_seq[sel_domain] <= leave_seq[sel_domain] + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_row_valid && rob_row_ready) alloc_seq <= grant_seq[in_domain];
    if (alloc_step && alloc_at_first) line_seq[alloc_line] <= alloc_seq;
  end

  a_release_order: assert property (@(posedge clk) disable iff (!rst_n) sel_fire |-> sel_seq == sel_expect);

  a_no_x:        assert property (@(posedge clk) disable iff (!rst_n)
                                  !$isunknown({rob_row_ready, rob_burst_valid, rob_line_valid,
                                               rob_line_free_valid, rob_stop_valid}));

endmodule

bind emp_rob emp_rob_chk u_rob_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sched_row_valid     (sched_row_valid),
    .rob_row_ready       (rob_row_ready),
    .sched_row_meta      (sched_row_meta),
    .sched_row_split     (sched_row_split),
    .rob_burst_valid     (rob_burst_valid),
    .rdq_burst_ready     (rdq_burst_ready),
    .rob_burst_domain    (rob_burst_domain),
    .rob_burst_addr      (rob_burst_addr),
    .rob_burst_beats     (rob_burst_beats),
    .rob_line_valid      (rob_line_valid),
    .deq_line_ready      (deq_line_ready),
    .rob_line_data       (rob_line_data),
    .rob_line_meta       (rob_line_meta),
    .rob_line_first      (rob_line_first),
    .rob_line_last       (rob_line_last),
    .rob_line_sb         (rob_line_sb),
    .rob_line_free_valid (rob_line_free_valid),
    .rob_stop_valid      (rob_stop_valid),
    .free_count          (free_count),
    .alloc_step          (alloc_step),
    .alloc_line          (alloc_line),
    .alloc_at_first      (alloc_at_first),
    .free_push           (free_push),
    .free_push_line      (free_push_line),
    .sel_fire            (sel_fire),
    .sel_domain          (sel_domain),
    .sel_line            (sel_line)
);
