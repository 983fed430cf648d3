// Read address copies of the emp_red finish buffer.
module emp_red_fin_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        read_slot,
    input logic [5:0]  group,
    input logic [79:0] buf_raddr,
    input logic [15:0] buf_select
);

  // Every bank's copy matches the read slot and group
  for (genvar bank = 0; bank < 16; bank++) begin : g_bank
    a_raddr: assert property (@(posedge clk) disable iff (!rst_n)
        buf_raddr[5*bank +: 5] == {read_slot, group[5:2]});
    a_select: assert property (@(posedge clk) disable iff (!rst_n)
        buf_select[bank] == (group[1:0] == bank % 4));
  end

endmodule

bind emp_red_fin emp_red_fin_chk u_emp_red_fin_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_slot  (read_slot),
    .group      (group),
    .buf_raddr  (buf_raddr),
    .buf_select (buf_select)
);
