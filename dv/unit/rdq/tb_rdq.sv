// AXI read queue against a slave model that reorders across IDs.
module tb_rdq;

`include "emp_defs.vh"

  localparam int WATCHDOG = 400000;
  localparam int NUM_IDS = 64;

  logic                     clk;
  logic                     rst_n;
  logic                     sched_ctl_valid;
  logic                     rdq_ctl_ready;
  logic [DOMAIN_W-1:0]      sched_ctl_domain;
  logic [ADDR_W-1:0]        sched_ctl_addr;
  logic [CTL_BEATS_W-1:0]   sched_ctl_beats;
  logic [DEST_W-1:0]        sched_ctl_dest;
  logic [STAGE_ID_W-1:0]    sched_ctl_dest_id;
  logic                     rob_burst_valid;
  logic                     rdq_burst_ready;
  logic [DOMAIN_W-1:0]      rob_burst_domain;
  logic [ADDR_W-1:0]        rob_burst_addr;
  logic [BURST_BEATS_W-1:0] rob_burst_beats;
  logic [TAG_W-1:0]         rdq_burst_tag;
  logic [AXI_ID_W-1:0]      axi_arid;
  logic [ADDR_W-1:0]        axi_araddr;
  logic [AXI_LEN_W-1:0]     axi_arlen;
  logic [2:0]               axi_arsize;
  logic [1:0]               axi_arburst;
  logic                     axi_arlock;
  logic [3:0]               axi_arcache;
  logic [2:0]               axi_arprot;
  logic                     axi_arvalid;
  logic                     axi_arready;
  logic [AXI_ID_W-1:0]      axi_rid;
  logic [AXI_DATA_W-1:0]    axi_rdata;
  logic [1:0]               axi_rresp;
  logic                     axi_rlast;
  logic                     axi_rvalid;
  logic                     axi_rready;
  logic [LINE_BITS-1:0]     rdq_r_data;
  logic                     rdq_r_err;
  logic                     rdq_desc_valid;
  logic [DSLOT_W-1:0]       rdq_desc_dslot;
  logic                     rdq_stage_valid;
  logic [STAGE_ID_W-1:0]    rdq_stage_line;
  logic                     rdq_rob_valid;
  logic [TAG_W-1:0]         rdq_rob_tag;
  logic                     rdq_rob_last;
  logic                     rdq_tag_free_valid;
  logic [DOMAIN_W-1:0]      rdq_tag_free_domain;

  emp_rdq dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .sched_ctl_valid    (sched_ctl_valid),
      .rdq_ctl_ready      (rdq_ctl_ready),
      .sched_ctl_domain   (sched_ctl_domain),
      .sched_ctl_addr     (sched_ctl_addr),
      .sched_ctl_beats    (sched_ctl_beats),
      .sched_ctl_dest     (sched_ctl_dest),
      .sched_ctl_dest_id  (sched_ctl_dest_id),
      .rob_burst_valid    (rob_burst_valid),
      .rdq_burst_ready    (rdq_burst_ready),
      .rob_burst_domain   (rob_burst_domain),
      .rob_burst_addr     (rob_burst_addr),
      .rob_burst_beats    (rob_burst_beats),
      .rdq_burst_tag      (rdq_burst_tag),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arlock         (axi_arlock),
      .axi_arcache        (axi_arcache),
      .axi_arprot         (axi_arprot),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .rdq_r_data         (rdq_r_data),
      .rdq_r_err          (rdq_r_err),
      .rdq_desc_valid     (rdq_desc_valid),
      .rdq_desc_dslot     (rdq_desc_dslot),
      .rdq_stage_valid    (rdq_stage_valid),
      .rdq_stage_line     (rdq_stage_line),
      .rdq_rob_valid      (rdq_rob_valid),
      .rdq_rob_tag        (rdq_rob_tag),
      .rdq_rob_last       (rdq_rob_last),
      .rdq_tag_free_valid (rdq_tag_free_valid),
      .rdq_tag_free_domain(rdq_tag_free_domain)
  );

  // One read as the testbench sees it
  class Req;
    bit                is_row;
    bit [DOMAIN_W-1:0] domain;
    bit [ADDR_W-1:0]   addr;
    int                beats;
    bit                dest;
    bit [7:0]          dest_id;
    bit [7:0]          tag;
    int                err_beat;
    bit [1:0]          err_resp;
    int                beat;
    longint            ready_at;
    int                salt;
  endclass

  // Test phase knobs
  int     ctl_rate;
  int     burst_rate;
  int     arready_rate;
  int     rvalid_rate;
  int     err_rate;
  int     lat_min;
  int     lat_max;
  bit     generate_on;

  // Testbench state
  longint cycle;
  Req     directed_ctl[$];
  Req     directed_burst[$];
  Req     ctl_cur;
  Req     burst_cur;
  Req     ar_expect[$];
  Req     id_q[NUM_IDS][$];
  Req     r_cur;
  bit     r_on;
  int     outstanding;
  int     max_outstanding;
  bit     row_tag_busy[NUM_TAGS];
  int     salt_next;
  int     reset_left;
  int     reset_req;

  // Expected routing for the next cycle
  bit                  exp_valid;
  bit                  exp_is_row;
  bit                  exp_dest;
  bit [7:0]            exp_dest_id;
  bit [7:0]            exp_line;
  bit [7:0]            exp_tag;
  bit                  exp_last;
  bit                  exp_err;
  bit [LINE_BITS-1:0]  exp_data;
  bit [DOMAIN_W-1:0]   exp_domain;

  // Tallies
  int n_desc;
  int n_stage;
  int n_rob;
  int n_err;
  int n_free;
  int n_resets;
  int n_reorder;
  int n_tag_stall;
  int n_first_cycle;
  int n_take;
  int n_ar;

  function automatic bit [31:0] mix(bit [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic bit [LINE_BITS-1:0] beat_data(bit [ADDR_W-1:0] addr, int beat, int salt);
    bit [LINE_BITS-1:0] d;
    for (int k = 0; k < LINE_BITS / 32; k++) begin
      d[k*32+:32] = mix(addr[37:6] + beat[31:0] * 32'd977 + k * 32'h10001 + salt[31:0] * 32'h9e3779b9);
    end
    return d;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Legal line-aligned address whose burst stays in its 4 KB page
  function automatic bit [ADDR_W-1:0] rand_addr(int beats);
    bit [ADDR_W-1:0] a;
    int line;
    a = {$urandom, $urandom};
    line = rand_range(0, 64 - beats);
    a[11:0] = 12'(line * 64);
    return a;
  endfunction

  function automatic Req new_ctl();
    Req r = new();
    r.is_row = 0;
    r.domain = 3'($urandom);
    r.beats = rand_range(1, MAX_CTL_BEATS);
    r.dest = $urandom % 2;
    if (r.dest == DEST_DESC) r.beats = 1;
    r.dest_id = (r.dest == DEST_DESC) ? 8'($urandom % NUM_DSLOTS) : 8'(rand_range(0, 255 - r.beats + 1));
    r.addr = rand_addr(r.beats);
    r.err_beat = -1;
    return r;
  endfunction

  function automatic Req new_burst();
    Req r = new();
    r.is_row = 1;
    r.domain = 3'($urandom);
    r.beats = ($urandom % 4 == 0) ? rand_range(1, MAX_ROW_LINES) : rand_range(1, 4);
    r.addr = rand_addr(r.beats);
    r.dest_id = 8'($urandom);
    r.err_beat = -1;
    return r;
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic clear_state();
    ctl_cur = null;
    burst_cur = null;
    ar_expect.delete();
    for (int i = 0; i < NUM_IDS; i++) id_q[i].delete();
    r_cur = null;
    r_on = 0;
    outstanding = 0;
    for (int t = 0; t < NUM_TAGS; t++) row_tag_busy[t] = 0;
    exp_valid = 0;
  endtask

  // Check the beat routed in this cycle
  task automatic check_route();
    bit any_valid;
    any_valid = rdq_desc_valid || rdq_stage_valid || rdq_rob_valid;
    if (!exp_valid) begin
      if (any_valid || rdq_tag_free_valid) $fatal(1, "cycle %0d: routed beat without an R beat", cycle);
      return;
    end
    if (!exp_is_row && exp_dest == DEST_DESC) begin
      if (!rdq_desc_valid || rdq_stage_valid || rdq_rob_valid || rdq_desc_dslot != exp_dest_id[DSLOT_W-1:0])
        $fatal(1, "cycle %0d: descriptor beat misrouted (slot %0d, want %0d)", cycle, rdq_desc_dslot, exp_dest_id);
      n_desc++;
    end else if (!exp_is_row) begin
      if (!rdq_stage_valid || rdq_desc_valid || rdq_rob_valid || rdq_stage_line != exp_line)
        $fatal(1, "cycle %0d: staging beat misrouted (line %0d, want %0d)", cycle, rdq_stage_line, exp_line);
      n_stage++;
    end else begin
      if (!rdq_rob_valid || rdq_desc_valid || rdq_stage_valid || rdq_rob_tag != exp_tag || rdq_rob_last != exp_last)
        $fatal(1, "cycle %0d: row beat misrouted (tag %0d last %0d, want %0d %0d)", cycle, rdq_rob_tag,
               rdq_rob_last, exp_tag, exp_last);
      n_rob++;
    end
    if (rdq_r_data != exp_data) $fatal(1, "cycle %0d: routed data differs", cycle);
    if (rdq_r_err != exp_err) $fatal(1, "cycle %0d: error flag %0d, want %0d", cycle, rdq_r_err, exp_err);
    if (exp_err) n_err++;
    if (rdq_tag_free_valid != exp_last) $fatal(1, "cycle %0d: tag free %0d, want %0d", cycle, rdq_tag_free_valid, exp_last);
    if (exp_last) begin
      if (rdq_tag_free_domain != exp_domain) $fatal(1, "cycle %0d: tag free domain %0d, want %0d", cycle,
                                                     rdq_tag_free_domain, exp_domain);
      outstanding--;
      n_free++;
      if (exp_is_row) row_tag_busy[exp_tag] = 0;
    end
  endtask

  // Accepted requests and the AR channel
  task automatic track_requests();
    if ((sched_ctl_valid && rdq_ctl_ready) || (rob_burst_valid && rdq_burst_ready)) n_take++;
    if (axi_arvalid && axi_arready) n_ar++;
    if (sched_ctl_valid && rdq_ctl_ready) begin
      ar_expect.push_back(ctl_cur);
      outstanding++;
      ctl_cur = null;
    end
    if (rob_burst_valid && rdq_burst_ready) begin
      if (row_tag_busy[rdq_burst_tag]) $fatal(1, "cycle %0d: tag %0d handed out twice", cycle, rdq_burst_tag);
      row_tag_busy[rdq_burst_tag] = 1;
      burst_cur.tag = rdq_burst_tag;
      ar_expect.push_back(burst_cur);
      outstanding++;
      burst_cur = null;
    end
    if (outstanding > NUM_TAGS) $fatal(1, "cycle %0d: %0d reads outstanding", cycle, outstanding);
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (rob_burst_valid && !rdq_burst_ready && !sched_ctl_valid && outstanding == NUM_TAGS) n_tag_stall++;

    if (axi_arvalid && axi_arready) begin
      Req r;
      if (ar_expect.size() == 0) $fatal(1, "cycle %0d: AR without a request", cycle);
      r = ar_expect.pop_front();
      if (axi_arid[5:3] != r.domain || axi_araddr != r.addr || axi_arlen != 8'(r.beats - 1))
        $fatal(1, "cycle %0d: AR id %0h addr %0h len %0d, want domain %0d addr %0h beats %0d", cycle, axi_arid,
               axi_araddr, axi_arlen, r.domain, r.addr, r.beats);
      if (axi_arsize != AXI_SIZE_64B || axi_arburst != AXI_BURST_INCR || axi_arlock || axi_arcache != 4'b0011 ||
          axi_arprot != 3'b000)
        $fatal(1, "cycle %0d: AR attributes wrong", cycle);
      if ({1'b0, axi_araddr[11:0]} + 13'((axi_arlen + 1) * 64) > 13'h1000)
        $fatal(1, "cycle %0d: AR crosses 4 KB", cycle);
      r.beat = 0;
      r.ready_at = cycle + rand_range(lat_min, lat_max);
      r.salt = salt_next++;
      id_q[axi_arid].push_back(r);
    end
  endtask

  // Slave R channel: any ready ID may go next, beats of one ID in order
  task automatic drive_r();
    int ready_ids[$];
    if (r_on && axi_rready) begin
      bit [1:0] resp = axi_rresp;
      exp_valid = 1;
      exp_is_row = r_cur.is_row;
      exp_dest = r_cur.dest;
      exp_dest_id = r_cur.dest_id;
      exp_line = r_cur.dest_id + 8'(r_cur.beat);
      exp_tag = r_cur.tag;
      exp_last = (r_cur.beat == r_cur.beats - 1);
      exp_err = (resp == AXI_RESP_SLVERR || resp == AXI_RESP_DECERR);
      exp_data = axi_rdata;
      exp_domain = r_cur.domain;
      if (axi_rdata != beat_data(r_cur.addr, r_cur.beat, r_cur.salt)) $fatal(1, "model data slip");
      r_cur.beat++;
      if (exp_last) begin
        void'(id_q[axi_rid].pop_front());
      end
      r_on = 0;
    end else begin
      exp_valid = 0;
    end
    if (r_on) return;

    for (int i = 0; i < NUM_IDS; i++) begin
      if (id_q[i].size() != 0 && id_q[i][0].ready_at <= cycle) ready_ids.push_back(i);
    end
    if (ready_ids.size() != 0 && int'($urandom % 100) < rvalid_rate) begin
      int pick = ready_ids[$urandom % ready_ids.size()];
      bit [1:0] resp;
      if (ready_ids.size() > 1) n_reorder++;
      r_cur = id_q[pick][0];
      if (r_cur.err_beat >= 0) begin
        resp = (r_cur.beat == r_cur.err_beat) ? r_cur.err_resp : AXI_RESP_OKAY;
      end else if (int'($urandom % 100) < err_rate) begin
        resp = ($urandom % 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      end else begin
        resp = ($urandom % 10 == 0) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
      end
      r_on = 1;
      axi_rvalid <= 1'b1;
      axi_rid <= 6'(pick);
      axi_rdata <= beat_data(r_cur.addr, r_cur.beat, r_cur.salt);
      axi_rresp <= resp;
      axi_rlast <= (r_cur.beat == r_cur.beats - 1);
    end else begin
      axi_rvalid <= 1'b0;
      axi_rid <= 6'($urandom);
      axi_rlast <= 1'($urandom);
    end
  endtask

  // Request sources, holding each request until it is taken
  task automatic drive_requests();
    if (ctl_cur == null) begin
      if (directed_ctl.size() != 0) ctl_cur = directed_ctl.pop_front();
      else if (generate_on && int'($urandom % 100) < ctl_rate) ctl_cur = new_ctl();
    end
    if (burst_cur == null) begin
      if (directed_burst.size() != 0) burst_cur = directed_burst.pop_front();
      else if (generate_on && int'($urandom % 100) < burst_rate) burst_cur = new_burst();
    end
    sched_ctl_valid <= (ctl_cur != null);
    if (ctl_cur != null) begin
      sched_ctl_domain <= ctl_cur.domain;
      sched_ctl_addr <= ctl_cur.addr;
      sched_ctl_beats <= 3'(ctl_cur.beats);
      sched_ctl_dest <= ctl_cur.dest;
      sched_ctl_dest_id <= ctl_cur.dest_id;
    end else begin
      sched_ctl_addr <= {$urandom, $urandom};
      sched_ctl_dest_id <= 8'($urandom);
    end
    rob_burst_valid <= (burst_cur != null);
    if (burst_cur != null) begin
      rob_burst_domain <= burst_cur.domain;
      rob_burst_addr <= burst_cur.addr;
      rob_burst_beats <= 6'(burst_cur.beats);
    end else begin
      rob_burst_addr <= {$urandom, $urandom};
    end
    axi_arready <= (int'($urandom % 100) < arready_rate);
  endtask

  // Main loop
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: outstanding %0d", outstanding);
    if (reset_req > 0) begin
      rst_n <= 1'b0;
      reset_left = reset_req;
      reset_req = 0;
      clear_state();
      n_resets++;
      drive_requests();
      axi_rvalid <= 1'b0;
    end else if (reset_left > 0) begin
      if (axi_arvalid || axi_rready || rdq_ctl_ready || rdq_burst_ready || rdq_desc_valid || rdq_stage_valid ||
          rdq_rob_valid || rdq_tag_free_valid)
        $fatal(1, "cycle %0d: activity in reset", cycle);
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        n_first_cycle++;
      end
      drive_requests();
      axi_rvalid <= 1'b0;
    end else begin
      check_route();
      track_requests();
      drive_r();
      drive_requests();
    end
  end

  task automatic apply_reset(int cycles);
    reset_req = cycles;
    wait (reset_req == 0 && reset_left == 0);
  endtask

  task automatic wait_drain(int limit);
    int waited = 0;
    generate_on = 0;
    while (outstanding != 0 || ctl_cur != null || burst_cur != null || ar_expect.size() != 0 ||
           directed_ctl.size() != 0 || directed_burst.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "drain stuck: outstanding %0d", outstanding);
    end
  endtask

  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic Req directed(bit is_row, int domain, bit [ADDR_W-1:0] addr, int beats, bit dest, int dest_id,
                                  int err_beat, bit [1:0] err_resp);
    Req r = new();
    r.is_row = is_row;
    r.domain = 3'(domain);
    r.addr = addr;
    r.beats = beats;
    r.dest = dest;
    r.dest_id = 8'(dest_id);
    r.err_beat = err_beat;
    r.err_resp = err_resp;
    return r;
  endfunction

  initial begin
    void'($urandom(32'h5eed_0001));
    rst_n = 1'b0;
    reset_left = 3;
    reset_req = 0;
    cycle = 0;
    generate_on = 0;
    sched_ctl_valid = 0;
    rob_burst_valid = 0;
    axi_arready = 0;
    axi_rvalid = 0;
    axi_rid = 0;
    axi_rdata = '0;
    axi_rresp = 0;
    axi_rlast = 0;
    ctl_rate = 30;
    burst_rate = 60;
    arready_rate = 70;
    rvalid_rate = 80;
    err_rate = 3;
    lat_min = 1;
    lat_max = 40;
    clear_state();
    wait (reset_left == 0);

    // Directed: descriptor, staging with a DECERR, SLVERR on the third beat of
    // a four-beat row, a full 33-beat row at the end of a page, and five rows
    // of one domain so that two share an ID
    directed_ctl.push_back(directed(0, 1, 48'h0000_1234_5000, 1, DEST_DESC, 7, -1, 0));
    directed_ctl.push_back(directed(0, 2, 48'h0000_0000_8F00, 4, DEST_STAGE, 12, 1, AXI_RESP_DECERR));
    directed_ctl.push_back(directed(0, 3, 48'h0000_0000_9000, 1, DEST_DESC, 31, 0, AXI_RESP_SLVERR));
    directed_burst.push_back(directed(1, 4, 48'h0000_00AB_C040, 4, 0, 0, 2, AXI_RESP_SLVERR));
    directed_burst.push_back(directed(1, 5, 48'h0000_0001_07C0, 33, 0, 0, 32, AXI_RESP_DECERR));
    for (int i = 0; i < 5; i++)
      directed_burst.push_back(directed(1, 6, 48'h0000_0002_0000 + 48'(i * 4096), 2 + i, 0, 0, -1, 0));
    wait_drain(5000);
    if (n_err < 4) $fatal(1, "directed errors not seen: %0d", n_err);

    // Random traffic with reorder and errors, reset in the middle
    generate_on = 1;
    run_cycles(20000);
    apply_reset(4);
    generate_on = 1;
    run_cycles(20000);
    wait_drain(20000);

    // Long memory latency: every tag in use, then reset with the tags full
    lat_min = 300;
    lat_max = 900;
    burst_rate = 90;
    ctl_rate = 40;
    generate_on = 1;
    run_cycles(15000);
    if (max_outstanding != NUM_TAGS) $fatal(1, "tags never ran out: max %0d", max_outstanding);
    apply_reset(2);
    generate_on = 1;
    run_cycles(10000);
    wait_drain(20000);

    // Slow AR and R
    lat_min = 1;
    lat_max = 100;
    arready_rate = 20;
    rvalid_rate = 30;
    err_rate = 10;
    generate_on = 1;
    run_cycles(20000);
    wait_drain(40000);

    // Full rate: with ARREADY high and both sources valid in every cycle, a
    // request is taken and leaves on AR in every cycle while tags last
    arready_rate = 100;
    rvalid_rate = 80;
    err_rate = 3;
    lat_min = 1;
    lat_max = 40;
    ctl_rate = 100;
    burst_rate = 100;
    generate_on = 1;
    run_cycles(5);
    begin
      int takes_before;
      int ar_before;
      takes_before = n_take;
      ar_before = n_ar;
      run_cycles(100);
      if (n_take - takes_before != 100 || n_ar - ar_before != 100)
        $fatal(1, "full rate: %0d takes and %0d AR transfers in 100 cycles", n_take - takes_before, n_ar - ar_before);
    end
    wait_drain(20000);

    if (n_desc < 100 || n_stage < 100 || n_rob < 1000 || n_err < 50 || n_reorder < 100 || n_tag_stall < 10 ||
        n_resets < 2)
      $fatal(1, "coverage short: desc %0d stage %0d rob %0d err %0d reorder %0d stall %0d resets %0d", n_desc, n_stage,
             n_rob, n_err, n_reorder, n_tag_stall, n_resets);
    $display("rdq: %0d descriptor, %0d staging, %0d row beats, %0d errors, %0d frees, %0d reorder picks, %0d resets",
             n_desc, n_stage, n_rob, n_err, n_free, n_reorder, n_resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
