// Clock, reset, APB and interrupt signals seen by the test environment
interface emp_tb_if;
  logic            clk;
  logic            rst_n;
  logic            apb_psel;
  logic            apb_penable;
  logic            apb_pwrite;
  logic [15:0]     apb_paddr;
  logic [31:0]     apb_pwdata;
  logic [3:0]      apb_pstrb;
  logic [2:0]      apb_pprot;
  logic [31:0]     apb_prdata;
  logic            apb_pready;
  logic            apb_pslverr;
  logic [15:0]     irq;
  longint unsigned cycle = 0;
  longint unsigned abort_grant_count;
endinterface
