// Read address copies of the emp_red finish buffer.
module emp_red_fin_chk (
    clk,
    rst_n,
    read_slot,
    group,
    buf_raddr,
    buf_select
);

  `include "emp_defs.vh"

  localparam int BUF_ADDR_W = 1 + CHUNK_ID_W;
  localparam int FIN_SUBS   = CHUNK_W / FIN_W;
  localparam int BUF_BANKS  = PARTIALS * FIN_SUBS;
  localparam int SUB_W      = $clog2(FIN_SUBS);

  input logic                            clk;
  input logic                            rst_n;
  input logic                            read_slot;
  input logic [FIN_GROUP_W-1:0]          group;
  input logic [BUF_BANKS*BUF_ADDR_W-1:0] buf_raddr;
  input logic [BUF_BANKS-1:0]            buf_select;

  // Every bank's copy matches the read slot and group
  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    a_raddr: assert property (@(posedge clk) disable iff (!rst_n)
        buf_raddr[bank*BUF_ADDR_W +: BUF_ADDR_W] == {read_slot, group[FIN_GROUP_W-1:SUB_W]});
    a_select: assert property (@(posedge clk) disable iff (!rst_n)
        buf_select[bank] == (group[SUB_W-1:0] == bank % FIN_SUBS));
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
