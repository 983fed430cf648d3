// APB4 slave checks on the emp_top ports
module emp_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0]  apb_pstrb,
    input logic [2:0]  apb_pprot,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr
);

  // Checks start after the first edge that sees rst_n low, because a reset
  // already low at time zero gives the flops no edge before that. The block
  // counts as in reset while rst_n is low and for two edges after it rises, and
  // as running from the third edge.
  logic armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  logic [2:0] reset_history;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_history <= 3'b000;
    else reset_history <= {reset_history[1:0], 1'b1};
  end
  wire in_reset = armed && (!rst_n || !reset_history[1]);
  wire out_of_reset = armed && rst_n && reset_history[1];
  wire running = armed && rst_n && reset_history[2];

  wire access = apb_psel && apb_penable;
  wire [55:0] request = {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot};

  // Reset
  a_pready_in_reset: assert property (@(posedge clk) in_reset |-> !apb_pready)
    else $error("apb: PREADY high in reset");

  // Known values
  a_pready_known: assert property (@(posedge clk) disable iff (!out_of_reset) !$isunknown(apb_pready))
    else $error("apb: PREADY unknown");
  a_response_known: assert property (@(posedge clk) disable iff (!out_of_reset)
      access && apb_pready |-> !$isunknown({apb_prdata, apb_pslverr}))
    else $error("apb: PRDATA or PSLVERR unknown at the end of an access");
  a_control_known: assert property (@(posedge clk) disable iff (!rst_n || !armed) !$isunknown({apb_psel, apb_penable}))
    else $error("apb: PSEL or PENABLE unknown");

  // Requester side, to catch driver slips
  a_setup_then_access: assert property (@(posedge clk) disable iff (!rst_n || !armed)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
    else $error("apb: setup phase not followed by an access phase");
  a_setup_stable: assert property (@(posedge clk) disable iff (!rst_n || !armed)
      apb_psel && !apb_penable |=> $stable(request))
    else $error("apb: request changed between setup and access");
  a_access_hold: assert property (@(posedge clk) disable iff (!rst_n || !armed)
      access && !apb_pready |=> access && $stable(request))
    else $error("apb: request dropped or changed during wait states");
  a_penable_with_psel: assert property (@(posedge clk) disable iff (!rst_n || !armed) apb_penable |-> apb_psel)
    else $error("apb: PENABLE without PSEL");

endmodule

bind emp_top emp_apb_chk u_apb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pprot  (apb_pprot),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr)
);
