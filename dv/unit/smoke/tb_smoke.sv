module tb_smoke;
  logic clk = 0, rst_n = 0;
  always #5 clk = ~clk;
  logic iv, ir, ov, orr; logic [7:0] id, od; logic [2:0] cnt;
  emp_fifo #(.WIDTH(8), .DEPTH(4), .CNT_W(3)) dut (.clk(clk), .rst_n(rst_n), .in_valid(iv), .in_ready(ir), .in_data(id),
    .out_valid(ov), .out_ready(orr), .out_data(od), .count(cnt));
  int sent = 0, got = 0;
  initial begin
    iv = 0; orr = 0; id = 0;
    repeat (3) @(posedge clk); rst_n = 1;
    fork
      while (sent < 200) begin @(negedge clk); iv = ($urandom % 2); id = sent[7:0]; @(posedge clk); if (iv && ir) sent++; end
      while (got < 200) begin @(negedge clk); orr = ($urandom % 2); @(posedge clk); if (ov && orr) begin if (od != got[7:0]) $fatal(1, "order"); got++; end end
    join_any
    wait (got == 200);
    $display("TEST PASSED"); $finish;
  end
endmodule
