// Ready held low in reset, instantiated by the unit checkers.
module emp_reset_ready_chk #(
    parameter string UNIT = "unit"
) (
    input logic clk,
    input logic rst_n,
    input logic ready
);

  // The rule starts once the reset has reached the flops. A reset that is low
  // from time zero has no falling edge, so the simulator keeps the random
  // initial state until the first clock edge.
  logic reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_applied <= 1'b1;

  a_no_ready_in_reset: assert property (@(posedge clk) reset_applied && !rst_n |-> !ready)
    else $error("%s: ready in reset", UNIT);

endmodule
