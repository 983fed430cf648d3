// Two kit flops in a chain, the UDP check of make gls
`timescale 1ns / 1ps
module gls_flop_chain;

  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  reg     in = 1'b0;
  wire    first_n;
  wire    first;
  wire    second_n;
  integer cycle;
  integer errors = 0;

  DFFASRHQNx1_ASAP7_75t_R first_flop (
      .QN    (first_n),
      .D     (in),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );

  INVx1_ASAP7_75t_R invert (
      .A(first_n),
      .Y(first)
  );

  DFFASRHQNx1_ASAP7_75t_R second_flop (
      .QN    (second_n),
      .D     (first),
      .RESETN(rst_n),
      .SETN  (1'b1),
      .CLK   (clk)
  );

  always #5 clk = ~clk;

  // A one-cycle pulse must reach the second flop one edge after the first.
  // On the unchanged kit models, Verilator 5.052 moves it through both flops
  // on the same edge, while Icarus Verilog gets it right.
  initial begin
    for (cycle = 0; cycle < 8; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == 1) rst_n = 1'b1;
      in = (cycle == 3);
      #1;
      if (first !== (cycle == 4) || !second_n !== (cycle == 5)) begin
        $display("cycle %0d: first %b second %b", cycle, first, !second_n);
        errors = errors + 1;
      end
    end
    if (errors == 0) $display("flop chain passed");
    else $display("flop chain failed");
    $finish;
  end

endmodule
