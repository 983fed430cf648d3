// Bound checkers for the shared FIFO and round-robin arbiter.
module emp_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  // Fill level
  a_count_range: assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_valid_count: assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0));
  a_ready_room:  assert property (@(posedge clk) disable iff (!rst_n)
                                  (count == DEPTH && !out_ready) |-> !in_ready);

  // Data held while the consumer waits
  a_out_stable:  assert property (@(posedge clk) disable iff (!rst_n)
                                  (out_valid && !out_ready) |=> (out_valid && $stable(out_data)));

  // No X on the handshake outside reset
  a_no_x:        assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_ready, out_valid}));

endmodule

module emp_rr_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant,
    input logic         any
);

  a_onehot:  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_subset:  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_any:     assert property (@(posedge clk) disable iff (!rst_n) any == (req != '0));
  a_granted: assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0));

endmodule

bind emp_fifo emp_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind emp_rr_arb emp_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant),
    .any    (any)
);
