// Handshake and buffer checks for emp_deq.
module emp_deq_chk (
    clk,
    rst_n,
    rob_line_valid,
    deq_line_ready,
    deq_chunk_valid,
    red_chunk_ready,
    deq_chunk_data,
    deq_chunk_meta,
    deq_chunk_index,
    deq_chunk_last,
    deq_uchunk_valid,
    upd_chunk_ready,
    deq_chunk_state,
    buf_used,
    buf_done,
    alloc,
    exit_valid,
    running,
    skid_valid,
    skid_data,
    skid_meta,
    hold_free
);

  `include "emp_defs.vh"

  localparam int BUF_DEPTH = 16;
  localparam int BUF_CNT_W = 5;

  input logic clk;
  input logic rst_n;
  input logic rob_line_valid;
  input logic deq_line_ready;
  input logic deq_chunk_valid;
  input logic red_chunk_ready;
  input logic [CHUNK_W-1:0] deq_chunk_data;
  input logic [RM_W-1:0] deq_chunk_meta;
  input logic [CHUNK_ID_W-1:0] deq_chunk_index;
  input logic deq_chunk_last;
  input logic deq_uchunk_valid;
  input logic upd_chunk_ready;
  input logic [FP_W-1:0] deq_chunk_state;
  input logic [BUF_CNT_W-1:0] buf_used;
  input logic [BUF_CNT_W-1:0] buf_done;
  input logic alloc;
  input logic exit_valid;
  input logic running;
  input logic skid_valid;
  input logic [LINE_BITS-1:0] skid_data;
  input logic [RM_W-1:0] skid_meta;
  input logic hold_free;

  logic [KIND_W-1:0] out_kind;
  logic [DIM_W-1:0]  out_dim;
  logic [BUF_CNT_W-1:0] in_flight;
  logic              out_any;
  logic              out_rows;

  assign out_kind = deq_chunk_meta[RM_KIND_LSB +: KIND_W];
  assign out_dim  = deq_chunk_meta[RM_DIM_LSB +: DIM_W];
  assign out_any  = deq_chunk_valid || deq_uchunk_valid;
  assign out_rows = out_kind == KIND_ROW || out_kind == KIND_ZERO || out_kind == KIND_GRAD || out_kind == KIND_UPD;

  // Ready comes from the skid entry alone, and a skid line waits until the hold stage takes it
  a_ready_skid:   assert property (@(posedge clk) disable iff (!rst_n)
                                   deq_line_ready == (running && !skid_valid));
  a_skid_fill:    assert property (@(posedge clk) disable iff (!rst_n)
                                   (rob_line_valid && deq_line_ready && !hold_free) |=> skid_valid);
  a_skid_hold:    assert property (@(posedge clk) disable iff (!rst_n)
                                   (skid_valid && !hold_free) |=>
                                   (skid_valid && $stable({skid_data, skid_meta})));
  a_skid_drain:   assert property (@(posedge clk) disable iff (!rst_n)
                                   (skid_valid && hold_free) |=> !skid_valid);

  // Chunks hold while waiting
  a_chunk_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                   (deq_chunk_valid && !red_chunk_ready) |=>
                                   (deq_chunk_valid && $stable({deq_chunk_data, deq_chunk_meta, deq_chunk_index,
                                                                deq_chunk_last})));
  a_uchunk_hold:  assert property (@(posedge clk) disable iff (!rst_n)
                                   (deq_uchunk_valid && !upd_chunk_ready) |=>
                                   (deq_uchunk_valid && $stable({deq_chunk_data, deq_chunk_meta, deq_chunk_index,
                                                                 deq_chunk_last, deq_chunk_state})));

  // Items of update jobs go only to emp_upd, gathers only to emp_red
  a_route_red:    assert property (@(posedge clk) disable iff (!rst_n)
                                   deq_chunk_valid |-> (!deq_chunk_meta[RM_UPD_BIT] && !deq_uchunk_valid &&
                                                        deq_chunk_state == '0));
  a_route_upd:    assert property (@(posedge clk) disable iff (!rst_n)
                                   deq_uchunk_valid |-> (deq_chunk_meta[RM_UPD_BIT] && out_kind != KIND_ZERO));
  a_state_upd:    assert property (@(posedge clk) disable iff (!rst_n)
                                   (deq_uchunk_valid && !(out_kind == KIND_UPD && deq_chunk_meta[RM_STATE_BIT])) |->
                                   deq_chunk_state == '0);

  // Markers are one item, rows end on their last chunk
  a_marker:       assert property (@(posedge clk) disable iff (!rst_n)
                                   (out_any && !out_rows) |->
                                   (deq_chunk_last && deq_chunk_index == 0 && deq_chunk_data == '0));
  a_last_chunk:   assert property (@(posedge clk) disable iff (!rst_n)
                                   (out_any && out_rows) |->
                                   (deq_chunk_last == ((int'(deq_chunk_index) + 1) * LANES >= int'(out_dim))));

  // A ZERO row chunk holds one value in the row's lanes and +0 past its end.
  // The value is +0 unless weighted, and emp_red replays it when a ZERO row
  // comes as one item.
  logic [FP_W-1:0] zero_value;
  logic            zero_chunk_ok;

  always_comb begin
    zero_value    = deq_chunk_data[FP_W-1:0];
    zero_chunk_ok = (deq_chunk_meta[RM_MODE_LSB +: MODE_W] == MODE_WSUM) || (zero_value == '0);
    for (int lane = 0; lane < LANES; lane++) begin
      if (int'(deq_chunk_index) * LANES + lane < int'(out_dim))
        zero_chunk_ok &= (deq_chunk_data[lane*FP_W +: FP_W] == zero_value);
      else
        zero_chunk_ok &= (deq_chunk_data[lane*FP_W +: FP_W] == '0);
    end
  end

  a_zero_row:     assert property (@(posedge clk) disable iff (!rst_n)
                                   (deq_chunk_valid && out_kind == KIND_ZERO) |-> zero_chunk_ok);

  // The pipeline never overruns the buffer
  a_buf_range:    assert property (@(posedge clk) disable iff (!rst_n) buf_done <= buf_used && buf_used <= BUF_DEPTH);
  a_alloc_room:   assert property (@(posedge clk) disable iff (!rst_n) alloc |-> buf_used < BUF_DEPTH);

  // Entries in the cores match allocations not yet out of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + alloc - exit_valid;
  end

  a_in_flight:    assert property (@(posedge clk) disable iff (!rst_n) in_flight == buf_used - buf_done);

  a_no_x:         assert property (@(posedge clk) disable iff (!rst_n)
                                   !$isunknown({deq_line_ready, deq_chunk_valid, deq_uchunk_valid}));

  // Nothing is accepted in reset
  emp_reset_ready_chk #(.UNIT("emp_deq")) u_reset_ready (.clk(clk), .rst_n(rst_n), .ready(deq_line_ready));

endmodule

bind emp_deq emp_deq_chk u_deq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rob_line_valid  (rob_line_valid),
    .deq_line_ready  (deq_line_ready),
    .deq_chunk_valid (deq_chunk_valid),
    .red_chunk_ready (red_chunk_ready),
    .deq_chunk_data  (deq_chunk_data),
    .deq_chunk_meta  (deq_chunk_meta),
    .deq_chunk_index (deq_chunk_index),
    .deq_chunk_last  (deq_chunk_last),
    .deq_uchunk_valid(deq_uchunk_valid),
    .upd_chunk_ready (upd_chunk_ready),
    .deq_chunk_state (deq_chunk_state),
    .buf_used        (buf_used),
    .buf_done        (buf_done),
    .alloc           (alloc),
    .exit_valid      (exit_valid),
    .running         (running),
    .skid_valid      (skid_valid),
    .skid_data       (skid_data),
    .skid_meta       (skid_meta),
    .hold_free       (hold_free)
);
