// Handshake and bookkeeping assertions for emp_red.
module emp_red_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   deq_chunk_valid,
    input logic                   red_chunk_ready,
    input logic [1023:0]          deq_chunk_data,
    input logic [194:0]           deq_chunk_meta,
    input logic [3:0]             deq_chunk_index,
    input logic                   deq_chunk_last,
    input logic                   red_out_valid,
    input logic                   wr_out_ready,
    input logic [255:0]           red_out_data,
    input logic [5:0]             red_out_group,
    input logic                   red_out_last,
    input logic [194:0]           red_out_meta,
    input logic [3:0]             event_count,
    input logic                   event_pop,
    input logic                   claim,
    input logic                   slot_open,
    input logic                   claim_push,
    input logic                   claim_room,
    input logic                   free_valid,
    input logic                   free_ptr,
    input logic [1:0]             slot_claimed,
    input logic                   direct_valid,
    input logic [1:0]             direct_part,
    input logic [3:0]             copy_valid
);

  // Input held while waiting (environment rule)
  property p_in_hold;
    @(posedge clk) disable iff (!rst_n)
      deq_chunk_valid && !red_chunk_ready |=> deq_chunk_valid &&
        $stable(deq_chunk_meta) && $stable(deq_chunk_index) && $stable(deq_chunk_last) && $stable(deq_chunk_data);
  endproperty
  a_in_hold: assume property (p_in_hold);

  // Output held while waiting
  property p_out_hold;
    @(posedge clk) disable iff (!rst_n)
      red_out_valid && !wr_out_ready |=> red_out_valid &&
        $stable(red_out_data) && $stable(red_out_group) && $stable(red_out_last) && $stable(red_out_meta);
  endproperty
  a_out_hold: assert property (p_out_hold);

  // Groups of a bag go out in order, and the stream restarts at zero
  logic [5:0] next_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_group <= '0;
    else if (red_out_valid && wr_out_ready) next_group <= red_out_last ? 6'd0 : red_out_group + 6'd1;
  end

  a_group_order: assert property (@(posedge clk) disable iff (!rst_n)
      red_out_valid |-> red_out_group == next_group);

  // Known control outputs
  a_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({red_out_valid, red_chunk_ready}));

  // Event and claim queues never overflow, a slot is claimed only when free
  a_event_bound: assert property (@(posedge clk) disable iff (!rst_n) event_count <= 4'd8);
  a_event_pop: assert property (@(posedge clk) disable iff (!rst_n) event_pop |-> event_count != 4'd0);
  a_claim_free: assert property (@(posedge clk) disable iff (!rst_n) claim |-> slot_open);
  a_claim_room: assert property (@(posedge clk) disable iff (!rst_n) claim_push |-> claim_room);

  // The finisher frees only a claimed slot, in turn
  a_free_claimed: assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> slot_claimed[free_ptr]);

  // A finish buffer bank takes a copy or a direct chunk, never both
  a_buf_port: assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid |-> !copy_valid[direct_part]);

  // Nothing is accepted in reset, once the reset has reached the flops. A
  // reset that is low from time zero has no falling edge, so the simulator
  // keeps the random initial state until the first clock edge.
  logic reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_applied <= 1'b1;

  a_no_ready_in_reset: assert property (@(posedge clk) reset_applied && !rst_n |-> !red_chunk_ready)
    else $error("emp_red: ready in reset");

endmodule

bind emp_red emp_red_chk u_emp_red_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .deq_chunk_valid (deq_chunk_valid),
    .red_chunk_ready (red_chunk_ready),
    .deq_chunk_data  (deq_chunk_data),
    .deq_chunk_meta  (deq_chunk_meta),
    .deq_chunk_index (deq_chunk_index),
    .deq_chunk_last  (deq_chunk_last),
    .red_out_valid   (red_out_valid),
    .wr_out_ready    (wr_out_ready),
    .red_out_data    (red_out_data),
    .red_out_group   (red_out_group),
    .red_out_last    (red_out_last),
    .red_out_meta    (red_out_meta),
    .event_count     (event_count),
    .event_pop       (event_pop),
    .claim           (claim),
    .slot_open       (slot_open),
    .claim_push      (claim_push),
    .claim_room      (claim_ready_unused),
    .free_valid      (fin_free_valid),
    .free_ptr        (free_ptr),
    .slot_claimed    (slot_claimed),
    .direct_valid    (direct_valid),
    .direct_part     (direct_part),
    .copy_valid      (copy_valid)
);
