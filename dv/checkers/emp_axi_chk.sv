// AXI4 master checks on the emp_top ports
module emp_axi_chk (
    input logic         clk,
    input logic         rst_n,

    input logic [5:0]   axi_arid,
    input logic [47:0]  axi_araddr,
    input logic [7:0]   axi_arlen,
    input logic [2:0]   axi_arsize,
    input logic [1:0]   axi_arburst,
    input logic         axi_arlock,
    input logic [3:0]   axi_arcache,
    input logic [2:0]   axi_arprot,
    input logic         axi_arvalid,
    input logic         axi_arready,

    input logic         axi_rready,

    input logic [5:0]   axi_awid,
    input logic [47:0]  axi_awaddr,
    input logic [7:0]   axi_awlen,
    input logic [2:0]   axi_awsize,
    input logic [1:0]   axi_awburst,
    input logic         axi_awlock,
    input logic [3:0]   axi_awcache,
    input logic [2:0]   axi_awprot,
    input logic         axi_awvalid,
    input logic         axi_awready,

    input logic [511:0] axi_wdata,
    input logic [63:0]  axi_wstrb,
    input logic         axi_wlast,
    input logic         axi_wvalid,
    input logic         axi_wready,

    input logic         axi_bready,

    input logic [15:0]  irq
);
  `include "emp_defs.vh"

  localparam PAGE_BYTES = 1 << PAGE_OFS_W;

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

  wire [70:0] ar_payload = {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock,
                            axi_arcache, axi_arprot};
  wire [70:0] aw_payload = {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock,
                            axi_awcache, axi_awprot};
  wire [576:0] w_payload = {axi_wdata, axi_wstrb, axi_wlast};

  wire [31:0] ar_end = {20'd0, axi_araddr[PAGE_OFS_W-1:0]} + (({24'd0, axi_arlen}) + 32'd1) * LINE_BYTES;
  wire [31:0] aw_end = {20'd0, axi_awaddr[PAGE_OFS_W-1:0]} + (({24'd0, axi_awlen}) + 32'd1) * LINE_BYTES;

  // Quiet in reset
  a_arvalid_in_reset: assert property (@(posedge clk) in_reset |-> !axi_arvalid)
    else $error("axi: ARVALID high in reset");
  a_awvalid_in_reset: assert property (@(posedge clk) in_reset |-> !axi_awvalid)
    else $error("axi: AWVALID high in reset");
  a_wvalid_in_reset: assert property (@(posedge clk) in_reset |-> !axi_wvalid)
    else $error("axi: WVALID high in reset");
  a_rready_in_reset: assert property (@(posedge clk) in_reset |-> !axi_rready)
    else $error("axi: RREADY high in reset");
  a_bready_in_reset: assert property (@(posedge clk) in_reset |-> !axi_bready)
    else $error("axi: BREADY high in reset");
  a_irq_in_reset: assert property (@(posedge clk) in_reset |-> irq == '0)
    else $error("axi: irq %h in reset", irq);

  // Known values outside reset
  a_known: assert property (@(posedge clk) disable iff (!out_of_reset)
      !$isunknown({axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready, irq}))
    else $error("axi: valid, ready or irq unknown");
  a_ar_known: assert property (@(posedge clk) disable iff (!out_of_reset) axi_arvalid |-> !$isunknown(ar_payload))
    else $error("axi: AR payload unknown");
  a_aw_known: assert property (@(posedge clk) disable iff (!out_of_reset) axi_awvalid |-> !$isunknown(aw_payload))
    else $error("axi: AW payload unknown");
  a_w_known: assert property (@(posedge clk) disable iff (!out_of_reset)
      axi_wvalid |-> !$isunknown({axi_wstrb, axi_wlast}))
    else $error("axi: W strobes or WLAST unknown");

  // R and B are always accepted
  a_rready_high: assert property (@(posedge clk) disable iff (!running) axi_rready)
    else $error("axi: RREADY low outside reset");
  a_bready_high: assert property (@(posedge clk) disable iff (!running) axi_bready)
    else $error("axi: BREADY low outside reset");

  // Valid held until ready, payload stable while waiting
  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(ar_payload))
    else $error("axi: AR dropped or changed while waiting");
  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(aw_payload))
    else $error("axi: AW dropped or changed while waiting");
  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(w_payload))
    else $error("axi: W dropped or changed while waiting");

  // Burst shape
  a_ar_shape: assert property (@(posedge clk) disable iff (!out_of_reset)
      axi_arvalid |-> axi_arsize == AXI_SIZE_64B && axi_arburst == AXI_BURST_INCR &&
                      axi_araddr[LINE_OFS_W-1:0] == '0)
    else $error("axi: read burst %h is not INCR of aligned 64-byte beats", axi_araddr);
  a_aw_shape: assert property (@(posedge clk) disable iff (!out_of_reset)
      axi_awvalid |-> axi_awsize == AXI_SIZE_64B && axi_awburst == AXI_BURST_INCR &&
                      axi_awaddr[LINE_OFS_W-1:0] == '0)
    else $error("axi: write burst %h is not INCR of aligned 64-byte beats", axi_awaddr);
  a_ar_page: assert property (@(posedge clk) disable iff (!out_of_reset) axi_arvalid |-> ar_end <= PAGE_BYTES)
    else $error("axi: read burst %h len %0d crosses 4 KB", axi_araddr, axi_arlen);
  a_aw_page: assert property (@(posedge clk) disable iff (!out_of_reset) axi_awvalid |-> aw_end <= PAGE_BYTES)
    else $error("axi: write burst %h len %0d crosses 4 KB", axi_awaddr, axi_awlen);
  a_ar_attr: assert property (@(posedge clk) disable iff (!out_of_reset)
      axi_arvalid |-> !axi_arlock && axi_arcache == AXI_CACHE_DEFAULT && axi_arprot == AXI_PROT_DEFAULT)
    else $error("axi: read lock, cache or prot wrong");
  a_aw_attr: assert property (@(posedge clk) disable iff (!out_of_reset)
      axi_awvalid |-> !axi_awlock && axi_awcache == AXI_CACHE_DEFAULT && axi_awprot == AXI_PROT_DEFAULT)
    else $error("axi: write lock, cache or prot wrong");
  a_aw_id: assert property (@(posedge clk) disable iff (!out_of_reset) axi_awvalid |-> axi_awid[5:4] == 2'b00)
    else $error("axi: write id %0d is not a queue number", axi_awid);
  a_ar_len: assert property (@(posedge clk) disable iff (!out_of_reset) axi_arvalid |-> axi_arlen < MAX_ROW_LINES)
    else $error("axi: read burst of %0d beats", axi_arlen + 1);
  a_aw_len: assert property (@(posedge clk) disable iff (!out_of_reset) axi_awvalid |-> axi_awlen < 16)
    else $error("axi: write burst of %0d beats", axi_awlen + 1);

endmodule

bind emp_top emp_axi_chk u_axi_chk (
    .clk        (clk),
    .rst_n      (rst_n),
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
    .axi_bready (axi_bready),
    .irq        (irq)
);
