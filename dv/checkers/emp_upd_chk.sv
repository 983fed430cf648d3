// Handshake, order and gradient slot assertions for emp_upd.
module emp_upd_chk (
    clk,
    rst_n,
    deq_uchunk_valid,
    upd_chunk_ready,
    deq_chunk_meta,
    upd_out_valid,
    wr_upd_ready,
    upd_out_data,
    upd_out_meta,
    upd_out_index,
    upd_out_last,
    upd_out_state,
    in_take,
    in_first,
    in_is_upd,
    in_is_marker,
    s1_valid,
    s1_grad,
    s1_first,
    s1_new_row,
    s1_domain,
    s1_gslot,
    lane_issue,
    lane_grad_read,
    lane_grad_addr,
    item_upd,
    lane_last,
    rowq_reserved,
    rowq_written,
    out_count,
    lanes_busy,
    req_count,
    step_count,
    item_count
);

  `include "emp_defs.vh"

  localparam int ROWQ_DEPTH = 128;
  localparam int ROWQ_CNT_W = 8;
  localparam int OUT_DEPTH = 16;
  localparam int OUT_CNT_W = 5;
  localparam int GSLOT_ID_W = DOMAIN_W + 1;
  localparam int NUM_GSLOTS = NUM_DOMAINS * 2;
  localparam int GRAD_ADDR_W = GSLOT_ID_W + UPD_GROUP_W;
  localparam int ORDER_DEPTH = 256;
  localparam int ORDER_W = 8;

  input logic clk;
  input logic rst_n;
  input logic deq_uchunk_valid;
  input logic upd_chunk_ready;
  input logic [RM_W-1:0] deq_chunk_meta;
  input logic upd_out_valid;
  input logic wr_upd_ready;
  input logic [LINE_BITS-1:0] upd_out_data;
  input logic [RM_W-1:0] upd_out_meta;
  input logic [UPD_GROUP_W-1:0] upd_out_index;
  input logic upd_out_last;
  input logic [FP_W-1:0] upd_out_state;
  input logic in_take;
  input logic in_first;
  input logic in_is_upd;
  input logic in_is_marker;
  input logic s1_valid;
  input logic s1_grad;
  input logic s1_first;
  input logic s1_new_row;
  input logic [DOMAIN_W-1:0] s1_domain;
  input logic s1_gslot;
  input logic lane_issue;
  input logic lane_grad_read;
  input logic [GRAD_ADDR_W-1:0] lane_grad_addr;
  input logic item_upd;
  input logic lane_last;
  input logic [ROWQ_CNT_W-1:0] rowq_reserved;
  input logic [ROWQ_CNT_W-1:0] rowq_written;
  input logic [OUT_CNT_W-1:0] out_count;
  input logic [OUT_CNT_W-1:0] lanes_busy;
  input logic [ROWQ_CNT_W-1:0] req_count;
  input logic [ROWQ_CNT_W-1:0] step_count;
  input logic [ROWQ_CNT_W-1:0] item_count;

  // Outputs hold while emp_wr waits
  a_out_hold: assert property (@(posedge clk) disable iff (!rst_n)
                               (upd_out_valid && !wr_upd_ready) |=>
                               (upd_out_valid && $stable({upd_out_data, upd_out_meta, upd_out_index, upd_out_last,
                                                          upd_out_state})));

  a_no_x: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({upd_chunk_ready, upd_out_valid}));

  // Nothing is taken or sent in reset
  logic reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_applied <= 1'b1;

  a_no_out_in_reset: assert property (@(posedge clk) reset_applied && !rst_n |-> !upd_out_valid)
    else $error("emp_upd: upd_out_valid in reset");

  emp_reset_ready_chk #(.UNIT("emp_upd")) u_reset_ready (.clk(clk), .rst_n(rst_n), .ready(upd_chunk_ready));

  // Queue bounds
  a_rowq_bound: assert property (@(posedge clk) disable iff (!rst_n)
                                 rowq_written <= rowq_reserved && rowq_reserved <= ROWQ_DEPTH);
  a_out_bound:  assert property (@(posedge clk) disable iff (!rst_n) (out_count + lanes_busy) <= OUT_DEPTH);
  a_item_bound: assert property (@(posedge clk) disable iff (!rst_n)
                                item_count <= rowq_reserved && int'(req_count) + int'(step_count) <= int'(item_count));
  a_issue_line: assert property (@(posedge clk) disable iff (!rst_n) lane_issue |-> rowq_written != 0);

  // Items leave in arrival order: kind, job slot and entry of every
  // transfer match the oldest item inside, and groups count up from zero
  logic [RM_W-1:0]        order_meta [ORDER_DEPTH];
  logic [ORDER_W-1:0]     order_head;
  logic [ORDER_W-1:0]     order_tail;
  logic [UPD_GROUP_W-1:0] next_index;
  logic                   item_enters;
  logic [RM_W-1:0]        head_meta;

  assign item_enters = in_take && ((in_is_upd && in_first) || in_is_marker);
  assign head_meta   = order_meta[order_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
      next_index <= '0;
    end else begin
      if (item_enters) order_tail <= order_tail + 1'b1;
      if (upd_out_valid && wr_upd_ready) begin
        next_index <= upd_out_last ? '0 : next_index + 1'b1;
        if (upd_out_last) order_head <= order_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_enters) order_meta[order_tail] <= deq_chunk_meta;
  end

  a_out_known: assert property (@(posedge clk) disable iff (!rst_n)
                                (upd_out_valid && wr_upd_ready) |-> order_head != order_tail);
  a_out_order: assert property (@(posedge clk) disable iff (!rst_n)
                                (upd_out_valid && wr_upd_ready) |-> upd_out_meta == head_meta)
    else $error("emp_upd: transfer of kind %0d entry %0d, expected kind %0d entry %0d",
                upd_out_meta[RM_KIND_LSB+:KIND_W], upd_out_meta[RM_ENTRY_LSB+:IDX_ENTRY_W],
                head_meta[RM_KIND_LSB+:KIND_W], head_meta[RM_ENTRY_LSB+:IDX_ENTRY_W]);
  a_out_index: assert property (@(posedge clk) disable iff (!rst_n)
                                (upd_out_valid && wr_upd_ready) |-> upd_out_index == next_index);
  a_out_marker: assert property (@(posedge clk) disable iff (!rst_n)
                                 (upd_out_valid && upd_out_meta[RM_KIND_LSB+:KIND_W] != KIND_UPD) |->
                                 (upd_out_last && upd_out_index == 0));

  // Gradient slots. A row reads the slot its domain's latest GRAD filled,
  // and no GRAD writes a slot between a row's arrival and its last read.
  logic [NUM_DOMAINS-1:0]   filled_slot;
  logic [ROWQ_CNT_W:0]      rows_inside [NUM_GSLOTS];
  logic [GSLOT_ID_W-1:0]    row_slot [ROWQ_DEPTH];
  logic [ORDER_W-1:0]       row_head;
  logic [ORDER_W-1:0]       row_tail;
  logic [GSLOT_ID_W-1:0]    s1_slot_id;
  logic [GSLOT_ID_W-1:0]    read_slot;
  logic                     row_done;

  assign s1_slot_id = {s1_domain, s1_gslot};
  assign read_slot  = lane_grad_addr[GRAD_ADDR_W-1:UPD_GROUP_W];
  assign row_done   = lane_issue && item_upd && lane_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_slot <= '0;
      rows_inside <= '{default: '0};
      row_head    <= '0;
      row_tail    <= '0;
    end else begin
      if (s1_valid && s1_grad && s1_first) filled_slot[s1_domain] <= s1_gslot;
      if (s1_new_row) row_tail <= row_tail + 1'b1;
      if (row_done) row_head <= row_head + 1'b1;
      for (int s = 0; s < NUM_GSLOTS; s++) begin
        rows_inside[s] <= rows_inside[s] + (s1_new_row && s1_slot_id == s) - (row_done && read_slot == s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_new_row) row_slot[row_tail[6:0]] <= s1_slot_id;
  end

  a_row_slot:  assert property (@(posedge clk) disable iff (!rst_n)
                                s1_new_row |-> s1_gslot == filled_slot[s1_domain]);
  a_read_slot: assert property (@(posedge clk) disable iff (!rst_n)
                                lane_grad_read |-> (row_head != row_tail && read_slot == row_slot[row_head[6:0]]));
  a_slot_kept: assert property (@(posedge clk) disable iff (!rst_n)
                                (s1_valid && s1_grad) |-> rows_inside[s1_slot_id] == 0)
    else $error("emp_upd: gradient slot %0d written with %0d rows inside", s1_slot_id, rows_inside[s1_slot_id]);

  // Interesting cases
  c_out_stall:  cover property (@(posedge clk) disable iff (!rst_n) upd_out_valid && !wr_upd_ready);
  c_in_stall:   cover property (@(posedge clk) disable iff (!rst_n) deq_uchunk_valid && !upd_chunk_ready);
  c_slot_reuse: cover property (@(posedge clk) disable iff (!rst_n) s1_valid && s1_grad && s1_first &&
                                rows_inside[{s1_domain, !s1_gslot}] != 0);

endmodule

bind emp_upd emp_upd_chk u_upd_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .deq_uchunk_valid(deq_uchunk_valid),
    .upd_chunk_ready (upd_chunk_ready),
    .deq_chunk_meta  (deq_chunk_meta),
    .upd_out_valid   (upd_out_valid),
    .wr_upd_ready    (wr_upd_ready),
    .upd_out_data    (upd_out_data),
    .upd_out_meta    (upd_out_meta),
    .upd_out_index   (upd_out_index),
    .upd_out_last    (upd_out_last),
    .upd_out_state   (upd_out_state),
    .in_take         (in_take),
    .in_first        (in_first),
    .in_is_upd       (in_is_upd),
    .in_is_marker    (in_is_marker),
    .s1_valid        (s1_valid),
    .s1_grad         (s1_grad),
    .s1_first        (s1_first),
    .s1_new_row      (s1_new_row),
    .s1_domain       (s1_domain),
    .s1_gslot        (s1_gslot),
    .lane_issue      (lane_issue),
    .lane_grad_read  (lane_grad_read),
    .lane_grad_addr  (lane_grad_addr),
    .item_upd        (item_upd),
    .lane_last       (lane_last),
    .rowq_reserved   (rowq_reserved),
    .rowq_written    (rowq_written),
    .out_count       (out_count),
    .lanes_busy      (lanes_busy),
    .req_count       (req_count),
    .step_count      (step_count),
    .item_count      (item_count)
);
