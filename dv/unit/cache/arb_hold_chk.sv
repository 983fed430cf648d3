// Round-robin grant holds until it is taken or the requests change
module arb_hold_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  // Pointer moves only on advance
  a_grant_held: assert property (@(posedge clk) disable iff (!rst_n)
                                 !advance |=> (!$stable(req) || $stable(grant)));

endmodule

bind emp_rr_arb arb_hold_chk #(
    .N(N)
) u_arb_hold_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant)
);
