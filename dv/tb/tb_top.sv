// Top-level testbench: emp_top against the C reference model
module tb_top;
  import emp_tb_pkg::*;

  emp_tb_if tb_if ();
  emp_tb_env env;
  longint unsigned max_cycles = 3000000;

  // Clock and watchdog
  always begin
    tb_if.clk = 1'b0;
    #5;
    tb_if.clk = 1'b1;
    #5;
  end

  always @(posedge tb_if.clk) begin
    tb_if.cycle <= tb_if.cycle + 1;
    if (tb_if.cycle > max_cycles) $fatal(1, "watchdog: no end of test after %0d cycles", tb_if.cycle);
  end

  // Cover count of an abort in its queue's descriptor fetch grant cycle
  assign tb_if.abort_grant_count = u_dut.u_cover.abort_desc_grant_count;

  // AXI
  logic [5:0]   axi_arid;
  logic [47:0]  axi_araddr;
  logic [7:0]   axi_arlen;
  logic [2:0]   axi_arsize;
  logic [1:0]   axi_arburst;
  logic         axi_arlock;
  logic [3:0]   axi_arcache;
  logic [2:0]   axi_arprot;
  logic         axi_arvalid;
  logic         axi_arready;
  logic [5:0]   axi_rid;
  logic [511:0] axi_rdata;
  logic [1:0]   axi_rresp;
  logic         axi_rlast;
  logic         axi_rvalid;
  logic         axi_rready;
  logic [5:0]   axi_awid;
  logic [47:0]  axi_awaddr;
  logic [7:0]   axi_awlen;
  logic [2:0]   axi_awsize;
  logic [1:0]   axi_awburst;
  logic         axi_awlock;
  logic [3:0]   axi_awcache;
  logic [2:0]   axi_awprot;
  logic         axi_awvalid;
  logic         axi_awready;
  logic [511:0] axi_wdata;
  logic [63:0]  axi_wstrb;
  logic         axi_wlast;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [5:0]   axi_bid;
  logic [1:0]   axi_bresp;
  logic         axi_bvalid;
  logic         axi_bready;
  logic [15:0]  irq;

  emp_top u_dut (
      .clk        (tb_if.clk),
      .rst_n      (tb_if.rst_n),
      .apb_psel   (tb_if.apb_psel),
      .apb_penable(tb_if.apb_penable),
      .apb_pwrite (tb_if.apb_pwrite),
      .apb_paddr  (tb_if.apb_paddr),
      .apb_pwdata (tb_if.apb_pwdata),
      .apb_pstrb  (tb_if.apb_pstrb),
      .apb_pprot  (tb_if.apb_pprot),
      .apb_prdata (tb_if.apb_prdata),
      .apb_pready (tb_if.apb_pready),
      .apb_pslverr(tb_if.apb_pslverr),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock (axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .irq        (tb_if.irq)
  );

  emp_axi_mem u_mem (
      .clk        (tb_if.clk),
      .rst_n      (tb_if.rst_n),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock (axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready)
  );

  // Handshake and interrupt edges. Every sample here is taken before the edge's updates, as the
  // block and the memory sample them, so an AR and an APB access at one edge get one number.
  always @(posedge tb_if.clk) begin
    if (axi_arvalid === 1'b1 && axi_arready === 1'b1)
      u_mem.store.edge_ar(tb_if.cycle, axi_arid, axi_araddr, axi_arlen);
    if (axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rlast === 1'b1) u_mem.store.edge_r_last(tb_if.cycle, axi_rid);
    if (tb_if.apb_psel === 1'b1 && tb_if.apb_penable === 1'b1 && tb_if.apb_pready === 1'b1 &&
        tb_if.apb_pwrite === 1'b1)
      u_mem.store.edge_apb_write(tb_if.cycle);
    u_mem.store.edge_irq(tb_if.cycle, tb_if.irq);
  end

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    env = new(tb_if, u_mem.store);
    env.run();
  end

endmodule
