// AXI4 slave memory model for the top-level testbench
module emp_axi_mem (
    input  logic         clk,
    input  logic         rst_n,

    input  logic [5:0]   axi_arid,
    input  logic [47:0]  axi_araddr,
    input  logic [7:0]   axi_arlen,
    input  logic [2:0]   axi_arsize,
    input  logic [1:0]   axi_arburst,
    input  logic         axi_arlock,
    input  logic [3:0]   axi_arcache,
    input  logic [2:0]   axi_arprot,
    input  logic         axi_arvalid,
    output logic         axi_arready,

    output logic [5:0]   axi_rid,
    output logic [511:0] axi_rdata,
    output logic [1:0]   axi_rresp,
    output logic         axi_rlast,
    output logic         axi_rvalid,
    input  logic         axi_rready,

    input  logic [5:0]   axi_awid,
    input  logic [47:0]  axi_awaddr,
    input  logic [7:0]   axi_awlen,
    input  logic [2:0]   axi_awsize,
    input  logic [1:0]   axi_awburst,
    input  logic         axi_awlock,
    input  logic [3:0]   axi_awcache,
    input  logic [2:0]   axi_awprot,
    input  logic         axi_awvalid,
    output logic         axi_awready,

    input  logic [511:0] axi_wdata,
    input  logic [63:0]  axi_wstrb,
    input  logic         axi_wlast,
    input  logic         axi_wvalid,
    output logic         axi_wready,

    output logic [5:0]   axi_bid,
    output logic [1:0]   axi_bresp,
    output logic         axi_bvalid,
    input  logic         axi_bready
);
  import emp_tb_pkg::*;

  localparam NUM_IDS = 1 << AXI_ID_W;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [8:0]        beats;
    logic [8:0]        beat;
    logic [63:0]       ready_at;
    logic [8:0]        err_beat;
    logic [1:0]        err_resp;
  } read_burst_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [8:0]          beats;
    logic [63:0]         aw_cycle;
  } write_addr_t;

  typedef struct packed {
    logic [LINE_BITS-1:0]  data;
    logic [AXI_STRB_W-1:0] strb;
  } write_beat_t;

  typedef struct packed {
    logic [1:0]  resp;
    logic [63:0] ready_at;
    logic [31:0] log_index;
  } write_resp_t;

  emp_mem_store store = new();

  // In-flight state
  read_burst_t rd_q [NUM_IDS][$];
  write_addr_t aw_q [$];
  write_beat_t w_q [$];
  int unsigned w_len_q [$];
  int unsigned w_run = 0;
  write_resp_t b_q [NUM_IDS][$];


  // Oldest eligible head of a random ID
  function automatic int pick_read();
    int ids[$];
    for (int i = 0; i < NUM_IDS; i++)
      if (rd_q[i].size() != 0 && rd_q[i][0].ready_at <= store.cycle) ids.push_back(i);
    if (ids.size() == 0) return -1;
    return ids[store.urand(ids.size())];
  endfunction

  function automatic int pick_write_resp();
    int ids[$];
    for (int i = 0; i < NUM_IDS; i++)
      if (b_q[i].size() != 0 && b_q[i][0].ready_at <= store.cycle) ids.push_back(i);
    if (ids.size() == 0) return -1;
    return ids[store.urand(ids.size())];
  endfunction

  // Apply one complete write burst and queue its response
  function automatic void perform_write();
    write_addr_t aw;
    write_beat_t beat;
    write_resp_t b;
    logic [ADDR_W-1:0] line_addr;
    logic [LINE_BITS-1:0] line;
    logic [1:0] resp;
    aw = aw_q.pop_front();
    if (store.trace) $display("mem: %0d write id %0d addr %h beats %0d", store.cycle, aw.id, aw.addr, aw.beats);
    if (w_len_q[0] != aw.beats)
      $fatal(1, "axi_mem: write id %0d addr %h has %0d W beats for AWLEN %0d", aw.id, aw.addr, w_len_q[0],
             aw.beats - 1);
    void'(w_len_q.pop_front());
    b.resp = AXI_RESP_OKAY;
    for (int k = 0; k < aw.beats; k++) begin
      beat = w_q.pop_front();
      if (store.write_log) store.wlog_strb.push_back(beat.strb);
      line_addr = aw.addr + ADDR_W'(k) * LINE_BYTES;
      resp = store.write_beat_resp(line_addr);
      b.resp = store.worse(b.resp, resp);
      if (resp == AXI_RESP_OKAY && beat.strb != '0) begin
        line = store.read_line(line_addr);
        for (int j = 0; j < LINE_BYTES; j++) if (beat.strb[j]) line[8*j+:8] = beat.data[8*j+:8];
        store.lines[line_addr[ADDR_W-1:LINE_OFS_W]] = line;
      end
    end
    b.ready_at = store.cycle + 64'(store.write_latency(aw.addr));
    b.log_index = 32'(store.log_write(aw.id, aw.addr, aw.beats, aw.aw_cycle, b.resp));
    b_q[aw.id].push_back(b);
  endfunction

  // Read side
  int r_id;
  logic [1:0] r_resp;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid <= 1'b0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= '0;
      axi_rlast <= 1'b0;
      for (int i = 0; i < NUM_IDS; i++) rd_q[i].delete();
      store.rd_outstanding = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) store.rd_out_dom[d] = 0;
    end else begin
      store.cycle = store.cycle + 1;

      if (axi_arvalid && axi_arready) begin
        read_burst_t rb;
        store.check_addr("read", axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache,
                   axi_arprot, axi_arid[AXI_ID_W-1:AXI_SUB_W]);
        rb.addr = axi_araddr;
        rb.beats = 9'(axi_arlen) + 9'd1;
        rb.beat = '0;
        rb.ready_at = store.cycle + 64'(store.read_latency(axi_araddr));
        rb.err_beat = 9'(store.take_read_error_once(axi_arid, axi_araddr, 32'(axi_arlen) + 1, rb.err_resp));
        rd_q[axi_arid].push_back(rb);
        if (store.trace) $display("mem: %0d AR id %0d addr %h len %0d", store.cycle, axi_arid, axi_araddr, axi_arlen);
        store.ar_count++;
        store.count_read(axi_arid, axi_araddr, axi_arlen);
        store.rd_outstanding++;
        if (store.rd_outstanding > store.rd_outstanding_max) store.rd_outstanding_max = store.rd_outstanding;
      end
      axi_arready <= !store.backpressure || store.urand(100) >= store.ar_stall_pct;

      if (axi_rvalid && axi_rready) begin
        store.r_beats++;
        store.r_beats_dom[axi_rid[AXI_ID_W-1:AXI_SUB_W]]++;
        rd_q[axi_rid][0].beat = rd_q[axi_rid][0].beat + 9'd1;
        store.count_read_beat(rd_q[axi_rid][0].addr, rd_q[axi_rid][0].beat == rd_q[axi_rid][0].beats);
        if (rd_q[axi_rid][0].beat == rd_q[axi_rid][0].beats) begin
          void'(rd_q[axi_rid].pop_front());
          store.rd_outstanding--;
          store.rd_out_dom[axi_rid[AXI_ID_W-1:AXI_SUB_W]]--;
        end
      end
      if (!axi_rvalid || axi_rready) begin
        r_id = (store.backpressure && store.urand(100) < store.r_gap_pct) ? -1 : pick_read();
        if (r_id >= 0) begin
          axi_rvalid <= 1'b1;
          axi_rid <= r_id[AXI_ID_W-1:0];
          axi_rdata <= store.read_line(rd_q[r_id][0].addr + ADDR_W'(rd_q[r_id][0].beat) * LINE_BYTES);
          r_resp = store.read_resp(rd_q[r_id][0].addr, rd_q[r_id][0].beat, r_id[AXI_ID_W-1:AXI_SUB_W]);
          if (rd_q[r_id][0].beat == rd_q[r_id][0].err_beat) r_resp = store.worse(r_resp, rd_q[r_id][0].err_resp);
          axi_rresp <= r_resp;
          if (r_resp != AXI_RESP_OKAY) store.rd_error_beats++;
          axi_rlast <= (rd_q[r_id][0].beat + 9'd1 == rd_q[r_id][0].beats);
        end else begin
          axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // Write side
  int b_id;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_bid <= '0;
      axi_bresp <= '0;
      aw_q.delete();
      w_q.delete();
      w_len_q.delete();
      w_run = 0;
      for (int i = 0; i < NUM_IDS; i++) b_q[i].delete();
      for (int q = 0; q < NUM_QUEUES; q++) store.wr_out_q[q] = 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        write_addr_t aw;
        if (axi_awid[AXI_ID_W-1:QUEUE_W] != '0) $fatal(1, "axi_mem: write id %0d is not a queue number", axi_awid);
        store.check_addr("write", axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache,
                   axi_awprot, store.queue_domain[axi_awid[QUEUE_W-1:0]]);
        aw.id = axi_awid;
        aw.addr = axi_awaddr;
        aw.beats = 9'(axi_awlen) + 9'd1;
        aw.aw_cycle = store.cycle;
        aw_q.push_back(aw);
        store.aw_count++;
        store.aw_count_q[axi_awid[QUEUE_W-1:0]]++;
        store.wr_out_q[axi_awid[QUEUE_W-1:0]]++;
      end
      axi_awready <= !store.backpressure || store.urand(100) >= store.aw_stall_pct;

      if (axi_wvalid && axi_wready) begin
        write_beat_t wb;
        wb.data = axi_wdata;
        wb.strb = axi_wstrb;
        w_q.push_back(wb);
        store.w_beats++;
        w_run++;
        if (axi_wlast) begin
          w_len_q.push_back(w_run);
          w_run = 0;
        end else if (w_run > 256) begin
          $fatal(1, "axi_mem: W burst of more than 256 beats without WLAST");
        end
      end
      axi_wready <= !store.backpressure || store.urand(100) >= store.w_stall_pct;

      while (aw_q.size() != 0 && w_len_q.size() != 0) perform_write();

      if (axi_bvalid && axi_bready) begin
        if (b_q[axi_bid][0].log_index != '1) store.wlog_b_cycle[b_q[axi_bid][0].log_index] = store.cycle;
        store.b_count_q[axi_bid[QUEUE_W-1:0]]++;
        store.wr_out_q[axi_bid[QUEUE_W-1:0]]--;
        void'(b_q[axi_bid].pop_front());
      end
      if (!axi_bvalid || axi_bready) begin
        b_id = pick_write_resp();
        if (b_id >= 0) begin
          axi_bvalid <= 1'b1;
          axi_bid <= b_id[AXI_ID_W-1:0];
          axi_bresp <= b_q[b_id][0].resp;
        end else begin
          axi_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
