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

    input logic [15:0]  irq,

    // Protection registers
    input logic [16*3-1:0]   regs_q_domain,
    input logic [16*48-1:0]  regs_w_base,
    input logic [16*48-1:0]  regs_w_size,
    input logic [32*48-1:0]  regs_s_base,
    input logic [32*32-1:0]  regs_s_rows,
    input logic [32*20-1:0]  regs_s_stride,
    input logic [32*10-1:0]  regs_s_dim,
    input logic [32*2-1:0]   regs_s_fmt,
    input logic [31:0]       regs_s_valid,
    input logic [31:0]       regs_s_update,
    input logic [31:0]       regs_s_state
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
  a_aw_len: assert property (@(posedge clk) disable iff (!out_of_reset) axi_awvalid |-> axi_awlen < MAX_ROW_LINES)
    else $error("axi: write burst of %0d beats", axi_awlen + 1);

  // Write protection. A write burst lies wholly inside a window of the
  // issuing queue's domain or inside the extent of one of its UPDATE slots.
  // Only update rows are longer than 16 beats, so those must lie in a slot.
  function automatic longint unsigned slot_extent_end(int slot);
    longint unsigned row_bytes;
    longint unsigned last_row;
    row_bytes = longint'(regs_s_dim[10*slot+:10]) * ((regs_s_fmt[2*slot+:2] == FMT_FP32) ? 4 : 2) +
                (regs_s_state[slot] ? STATE_BYTES : 0);
    last_row = longint'(regs_s_rows[32*slot+:32]) - 1;
    return (longint'(regs_s_base[48*slot+:48]) + last_row * longint'(regs_s_stride[20*slot+:20]) + row_bytes + 63) &
           ~64'd63;
  endfunction

  logic aw_in_window;
  logic aw_in_slot;

  always_comb begin
    longint unsigned lo;
    longint unsigned hi;
    int domain;
    lo = longint'(axi_awaddr);
    hi = lo + (longint'(axi_awlen) + 1) * LINE_BYTES;
    domain = int'(regs_q_domain[3*axi_awid[3:0]+:3]);
    aw_in_window = 1'b0;
    aw_in_slot = 1'b0;
    for (int w = 2 * domain; w < 2 * domain + 2; w++) begin
      if (lo >= longint'(regs_w_base[48*w+:48]) &&
          hi <= longint'(regs_w_base[48*w+:48]) + longint'(regs_w_size[48*w+:48]))
        aw_in_window = 1'b1;
    end
    for (int t = 4 * domain; t < 4 * domain + 4; t++) begin
      if (regs_s_valid[t] && regs_s_update[t] && regs_s_fmt[2*t+:2] != FMT_INT8 &&
          lo >= longint'(regs_s_base[48*t+:48]) && hi <= slot_extent_end(t))
        aw_in_slot = 1'b1;
    end
  end

  a_aw_protect: assert property (@(posedge clk) disable iff (!running)
      axi_awvalid |-> aw_in_window || aw_in_slot)
    else $error("axi: write burst %h len %0d of queue %0d lies outside its domain's windows and update slots",
                axi_awaddr, axi_awlen, axi_awid[3:0]);
  a_aw_long_row: assert property (@(posedge clk) disable iff (!running)
      axi_awvalid && axi_awlen >= 16 |-> aw_in_slot)
    else $error("axi: write burst %h of %0d beats is not an update row", axi_awaddr, axi_awlen + 1);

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
    .irq        (irq),
    .regs_q_domain (regs_q_domain),
    .regs_w_base   (regs_w_base),
    .regs_w_size   (regs_w_size),
    .regs_s_base   (regs_s_base),
    .regs_s_rows   (regs_s_rows),
    .regs_s_stride (regs_s_stride),
    .regs_s_dim    (regs_s_dim),
    .regs_s_fmt    (regs_s_fmt),
    .regs_s_valid  (regs_s_valid),
    .regs_s_update (regs_s_update),
    .regs_s_state  (regs_s_state)
);
