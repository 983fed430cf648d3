// Update unit against a C golden of the update numerics, over random GRAD,
// UPD, FAULT and END streams of several domains.
module tb_upd;

`include "emp_defs.vh"

  import "DPI-C" function int unsigned upd_ref_widen(input int fmt, input int unsigned bits);
  import "DPI-C" function int unsigned upd_ref_mean_scale(input int len);
  import "DPI-C" function void upd_ref_grad(input int domain, input int dim, input int unsigned grad[MAX_DIM]);
  import "DPI-C" function void upd_ref_row(input int domain, input int adagrad, input int unsigned scale,
                                           input int unsigned lr, input int unsigned eps, input int unsigned state,
                                           input int dim, input int unsigned row[MAX_DIM],
                                           output int unsigned updated[MAX_DIM], output int unsigned new_state);

  localparam int WATCHDOG = 3_000_000;
  localparam int DRAIN_LIMIT = 50_000;
  localparam int RANDOM_ITEMS = 2500;
  localparam int RATE_ROWS = 48;
  localparam int RATE_DIM = 128;
  localparam int TEST_DOMAINS = 4;
  localparam int DIM_CHOICES = 5;
  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam logic [31:0] MINUS_ONE = 32'hBF80_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Job broadcast
  logic                  dfetch_job_valid;
  logic                  idx_job_ready;
  logic [JSLOT_W-1:0]    dfetch_job_jslot;
  logic [FP_W-1:0]       dfetch_job_lr;
  logic [FP_W-1:0]       dfetch_job_eps;

  // Chunks in
  logic                  deq_uchunk_valid;
  logic                  upd_chunk_ready;
  logic [CHUNK_W-1:0]    deq_chunk_data;
  logic [RM_W-1:0]       deq_chunk_meta;
  logic [CHUNK_ID_W-1:0] deq_chunk_index;
  logic                  deq_chunk_last;
  logic [FP_W-1:0]       deq_chunk_state;

  // Rows out
  logic                   upd_out_valid;
  logic                   wr_upd_ready;
  logic [LINE_BITS-1:0]   upd_out_data;
  logic [RM_W-1:0]        upd_out_meta;
  logic [UPD_GROUP_W-1:0] upd_out_index;
  logic                   upd_out_last;
  logic [FP_W-1:0]        upd_out_state;

  emp_upd dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dfetch_job_valid(dfetch_job_valid),
      .idx_job_ready   (idx_job_ready),
      .dfetch_job_jslot(dfetch_job_jslot),
      .dfetch_job_lr   (dfetch_job_lr),
      .dfetch_job_eps  (dfetch_job_eps),
      .deq_uchunk_valid(deq_uchunk_valid),
      .upd_chunk_ready (upd_chunk_ready),
      .deq_chunk_data  (deq_chunk_data),
      .deq_chunk_meta  (deq_chunk_meta),
      .deq_chunk_index (deq_chunk_index),
      .deq_chunk_last  (deq_chunk_last),
      .deq_chunk_state (deq_chunk_state),
      .upd_out_valid   (upd_out_valid),
      .wr_upd_ready    (wr_upd_ready),
      .upd_out_data    (upd_out_data),
      .upd_out_meta    (upd_out_meta),
      .upd_out_index   (upd_out_index),
      .upd_out_last    (upd_out_last),
      .upd_out_state   (upd_out_state)
  );

  // Stimulus and expected transfers
  typedef struct {
    logic [RM_W-1:0]   meta;
    int                dim;
    int unsigned       elems[MAX_DIM];
    logic [FP_W-1:0]   state;
    bit                announce;
    logic [JSLOT_W-1:0] jslot;
    logic [FP_W-1:0]   lr;
    logic [FP_W-1:0]   eps;
  } item_t;

  typedef struct {
    logic [RM_W-1:0]        meta;
    logic [UPD_GROUP_W-1:0] index;
    bit                     last;
    logic [LINE_BITS-1:0]   data;
    bit                     check_data;
    logic [FP_W-1:0]        state;
    bit                     check_state;
  } expect_t;

  typedef struct {
    bit                 active;
    bit                 announce;
    logic [JSLOT_W-1:0] jslot;
    bit                 adagrad;
    logic [MODE_W-1:0]  mode;
    logic [FMT_W-1:0]   fmt;
    int                 dim;
    logic [FP_W-1:0]    lr;
    logic [FP_W-1:0]    eps;
    int                 bags_left;
    int                 entry;
  } job_t;

  item_t   items[$];
  expect_t expected[$];
  job_t    jobs[NUM_DOMAINS][2];
  bit      in_bag[NUM_DOMAINS];
  int      bag_job[NUM_DOMAINS];
  int      bag_rows_left[NUM_DOMAINS];
  int      bag_len[NUM_DOMAINS];
  bit      bag_edgy[NUM_DOMAINS];
  int      next_jslot = 0;
  int      dims[DIM_CHOICES] = '{8, 16, 24, 128, 512};

  // Value pools, FP32 and the stored FP16 and BF16 forms
  function automatic logic [31:0] pick_fp32(bit edgy);
    int r = $urandom_range(0, 99);
    logic sign = 1'($urandom);
    if (!edgy || r < 50) return {sign, 8'($urandom_range(112, 140)), 23'($urandom)};
    if (r < 58) return {sign, 31'h0};
    if (r < 66) return {sign, 8'h00, 23'($urandom)};
    if (r < 72) return {sign, 8'hFF, 23'h0};
    if (r < 76) return {sign, 8'hFF, 23'($urandom) | 23'h1};
    if (r < 84) return {sign, 8'($urandom_range(240, 254)), 23'($urandom)};
    if (r < 90) return {sign, 8'($urandom_range(1, 10)), 23'($urandom)};
    return $urandom;
  endfunction

  function automatic logic [15:0] pick_fp16(bit edgy);
    int r = $urandom_range(0, 99);
    logic sign = 1'($urandom);
    if (!edgy || r < 55) return {sign, 5'($urandom_range(8, 22)), 10'($urandom)};
    if (r < 63) return {sign, 15'h0};
    if (r < 73) return {sign, 5'h00, 10'($urandom)};
    if (r < 79) return {sign, 5'h1F, 10'h0};
    if (r < 83) return {sign, 5'h1F, 10'($urandom) | 10'h1};
    if (r < 90) return {sign, 15'h7BFF};
    return 16'($urandom);
  endfunction

  function automatic logic [31:0] pick_element(logic [FMT_W-1:0] fmt, bit edgy);
    logic [31:0] wide;
    case (fmt)
      FMT_FP16: return upd_ref_widen(1, {16'h0, pick_fp16(edgy)});
      FMT_BF16: begin
        wide = pick_fp32(edgy);
        return upd_ref_widen(2, {16'h0, wide[31:16]});
      end
      default: return pick_fp32(edgy);
    endcase
  endfunction

  function automatic logic [31:0] pick_lr();
    int r = $urandom_range(0, 99);
    if (r < 15) return MINUS_ONE;
    if (r < 18) return pick_fp32(1);
    return {1'($urandom), 8'($urandom_range(115, 128)), 23'($urandom)};
  endfunction

  function automatic logic [31:0] pick_eps();
    int r = $urandom_range(0, 99);
    if (r < 8) return 32'h0;
    if (r < 12) return {9'h0, 23'($urandom)};
    if (r < 15) return pick_fp32(1);
    return {1'b0, 8'($urandom_range(100, 120)), 23'($urandom)};
  endfunction

  function automatic logic [31:0] pick_state(bit edgy);
    if (edgy) return pick_fp32(1);
    return {1'b0, 8'($urandom_range(110, 135)), 23'($urandom)};
  endfunction

  function automatic logic [RM_W-1:0] random_meta();
    logic [RM_W-1:0] meta;
    for (int b = 0; b < RM_W; b += 32) meta[b+:32] = $urandom;
    return meta;
  endfunction

  function automatic logic [RM_W-1:0] item_meta(int domain, int which, logic [KIND_W-1:0] kind,
                                               logic [FP_W-1:0] weight);
    job_t job = jobs[domain][which];
    logic [RM_W-1:0] meta = random_meta();
    meta[RM_KIND_LSB+:KIND_W]     = kind;
    meta[RM_JSLOT_LSB+:JSLOT_W]   = job.jslot;
    meta[RM_DOMAIN_LSB+:DOMAIN_W] = DOMAIN_W'(domain);
    meta[RM_DIM_LSB+:DIM_W]       = DIM_W'(job.dim);
    meta[RM_FMT_LSB+:FMT_W]       = (kind == KIND_GRAD) ? FMT_GRAD : job.fmt;
    meta[RM_MODE_LSB+:MODE_W]     = job.mode;
    meta[RM_WEIGHT_LSB+:FP_W]     = weight;
    meta[RM_UPD_BIT]              = 1'b1;
    meta[RM_STATE_BIT]            = job.adagrad;
    meta[RM_ENTRY_LSB+:IDX_ENTRY_W] = IDX_ENTRY_W'(job.entry);
    return meta;
  endfunction

  function automatic void push_item(int domain, int which, item_t item);
    item.announce = jobs[domain][which].announce;
    item.jslot = jobs[domain][which].jslot;
    item.lr = jobs[domain][which].lr;
    item.eps = jobs[domain][which].eps;
    jobs[domain][which].announce = 0;
    items.push_back(item);
  endfunction

  function automatic void new_job(int domain, int which, bit adagrad, int dim, logic [FMT_W-1:0] fmt,
                                  logic [MODE_W-1:0] mode, int bags);
    job_t job;
    job.active = 1;
    job.announce = 1;
    job.jslot = JSLOT_W'(next_jslot);
    next_jslot = (next_jslot + 1) % NUM_JSLOTS;
    job.adagrad = adagrad;
    job.mode = mode;
    job.fmt = fmt;
    job.dim = dim;
    job.lr = pick_lr();
    job.eps = pick_eps();
    job.bags_left = bags;
    job.entry = $urandom_range(0, 1000);
    jobs[domain][which] = job;
  endfunction

  function automatic void random_job(int domain, int which);
    logic [MODE_W-1:0] mode;
    logic [FMT_W-1:0] fmt;
    int r = $urandom_range(0, 2);
    mode = (r == 0) ? MODE_SUM : (r == 1) ? MODE_WSUM : MODE_MEAN;
    r = $urandom_range(0, 2);
    fmt = (r == 0) ? FMT_FP32 : (r == 1) ? FMT_FP16 : FMT_BF16;
    new_job(domain, which, 1'($urandom), dims[$urandom_range(0, DIM_CHOICES - 1)], fmt, mode,
            $urandom_range(1, 5));
  endfunction

  // Markers
  function automatic void add_marker(int domain, int which, logic [KIND_W-1:0] kind);
    item_t item;
    expect_t want;
    item.meta = item_meta(domain, which, kind, $urandom);
    item.dim = jobs[domain][which].dim;
    item.state = $urandom;
    push_item(domain, which, item);
    want.meta = item.meta;
    want.index = 0;
    want.last = 1;
    want.check_data = 0;
    want.check_state = 0;
    expected.push_back(want);
    jobs[domain][which].active = 0;
  endfunction

  // GRAD: the bag's gradient, always FP32
  function automatic void add_grad(int domain, int which, int rows, bit edgy);
    item_t item;
    item.meta = item_meta(domain, which, KIND_GRAD, $urandom);
    item.dim = jobs[domain][which].dim;
    item.state = $urandom;
    for (int d = 0; d < MAX_DIM; d++) item.elems[d] = (d < item.dim) ? pick_fp32(edgy) : 0;
    upd_ref_grad(domain, item.dim, item.elems);
    push_item(domain, which, item);
    in_bag[domain] = 1;
    bag_job[domain] = which;
    bag_rows_left[domain] = rows;
    bag_len[domain] = rows + $urandom_range(0, 2);
    bag_edgy[domain] = edgy;
    jobs[domain][which].bags_left--;
  endfunction

  // UPD: one row with its expected groups
  function automatic void add_row(int domain, bit edgy);
    item_t item;
    int which = bag_job[domain];
    logic [FP_W-1:0] scale;
    int unsigned updated[MAX_DIM];
    int unsigned new_state;
    int groups;

    case (jobs[domain][which].mode)
      MODE_WSUM: scale = pick_fp32(bag_edgy[domain] || ($urandom_range(0, 9) == 0));
      MODE_MEAN: scale = upd_ref_mean_scale(bag_len[domain]);
      default:   scale = ONE;
    endcase
    item.meta = item_meta(domain, which, KIND_UPD, scale);
    item.dim = jobs[domain][which].dim;
    item.state = jobs[domain][which].adagrad ? pick_state(edgy) : $urandom;
    for (int d = 0; d < MAX_DIM; d++) item.elems[d] = (d < item.dim) ? pick_element(jobs[domain][which].fmt, edgy) : 0;
    upd_ref_row(domain, int'(jobs[domain][which].adagrad), scale, jobs[domain][which].lr, jobs[domain][which].eps,
                item.state, item.dim, item.elems, updated, new_state);
    push_item(domain, which, item);

    groups = (item.dim + UPD_LANES - 1) / UPD_LANES;
    for (int g = 0; g < groups; g++) begin
      expect_t want;
      want.meta = item.meta;
      want.index = UPD_GROUP_W'(g);
      want.last = (g == groups - 1);
      for (int e = 0; e < UPD_LANES; e++) want.data[e*FP_W+:FP_W] = updated[g*UPD_LANES+e];
      want.check_data = 1;
      want.state = new_state;
      want.check_state = jobs[domain][which].adagrad;
      expected.push_back(want);
    end
    jobs[domain][which].entry++;
    bag_rows_left[domain]--;
    if (bag_rows_left[domain] == 0) in_bag[domain] = 0;
  endfunction

  // Next item of one domain: a bag's rows, or at a bag boundary the next bag,
  // END or FAULT of one of the domain's two jobs
  function automatic void next_item(int domain, int fault_pct);
    int which;
    int rows;
    if (in_bag[domain]) begin
      if ($urandom_range(1, 100) <= fault_pct) begin
        add_marker(domain, bag_job[domain], KIND_FAULT);
        in_bag[domain] = 0;
      end else begin
        add_row(domain, ($urandom_range(0, 3) == 0));
      end
      return;
    end
    which = $urandom_range(0, 1);
    if (!jobs[domain][which].active) random_job(domain, which);
    if (jobs[domain][which].bags_left == 0) begin
      add_marker(domain, which, KIND_END);
      return;
    end
    if ($urandom_range(1, 100) <= fault_pct) begin
      add_marker(domain, which, KIND_FAULT);
      return;
    end
    rows = (jobs[domain][which].dim >= 512) ? $urandom_range(0, 3) : $urandom_range(0, 8);
    add_grad(domain, which, rows, ($urandom_range(0, 3) == 0));
  endfunction

  function automatic void reset_streams();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      in_bag[d] = 0;
      jobs[d][0].active = 0;
      jobs[d][1].active = 0;
    end
  endfunction

  // Driver
  int  valid_pct = 100;
  int  ready_pct = 100;
  int  idle_pct = 0;
  bit  stop_driver = 0;

  function automatic void idle_inputs();
    deq_uchunk_valid = 1'b0;
    deq_chunk_meta = random_meta();
    for (int b = 0; b < CHUNK_W; b += 32) deq_chunk_data[b+:32] = $urandom;
    deq_chunk_index = CHUNK_ID_W'($urandom);
    deq_chunk_last = 1'($urandom);
    deq_chunk_state = $urandom;
  endfunction

  // A broadcast that emp_idx does not take must not be captured
  task automatic announce(logic [JSLOT_W-1:0] jslot, logic [FP_W-1:0] lr, logic [FP_W-1:0] eps);
    forever begin
      @(negedge clk);
      dfetch_job_valid = 1'b1;
      dfetch_job_jslot = jslot;
      dfetch_job_lr = lr;
      dfetch_job_eps = eps;
      idx_job_ready = ($urandom_range(0, 2) != 0);
      if (idx_job_ready) break;
      dfetch_job_lr = $urandom;
      dfetch_job_eps = $urandom;
    end
    @(negedge clk);
    dfetch_job_valid = 1'b0;
    idx_job_ready = 1'(($urandom));
    dfetch_job_jslot = JSLOT_W'($urandom);
  endtask

  task automatic send_items();
    while (items.size() != 0 && !stop_driver) begin
      item_t item = items.pop_front();
      logic [KIND_W-1:0] kind = item.meta[RM_KIND_LSB+:KIND_W];
      int chunks = (kind == KIND_GRAD || kind == KIND_UPD) ? (item.dim + LANES - 1) / LANES : 1;
      if (item.announce) announce(item.jslot, item.lr, item.eps);
      for (int c = 0; c < chunks && !stop_driver; c++) begin
        @(negedge clk);
        while ($urandom_range(1, 100) > valid_pct) begin
          idle_inputs();
          @(negedge clk);
        end
        deq_uchunk_valid = 1'b1;
        deq_chunk_meta = item.meta;
        deq_chunk_index = CHUNK_ID_W'(c);
        deq_chunk_last = (c == chunks - 1);
        deq_chunk_state = item.state;
        for (int e = 0; e < LANES; e++) deq_chunk_data[e*FP_W+:FP_W] = (kind == KIND_GRAD || kind == KIND_UPD) ?
                                                                        item.elems[c*LANES+e] : 0;
        forever begin
          @(posedge clk);
          if (upd_chunk_ready || stop_driver) break;
          @(negedge clk);
        end
        #1;
        idle_inputs();
      end
    end
  endtask

  always @(negedge clk) wr_upd_ready = ($urandom_range(1, 100) <= ready_pct);

  // Checker
  longint cycle = 0;
  int     out_seen = 0;
  longint first_out = -1;
  longint last_out = -1;
  int     rate_outs = 0;

  function automatic bit is_nan32(logic [31:0] value);
    return value[30:23] == 8'hFF && value[22:0] != 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d items and %0d transfers left", items.size(), expected.size());
    if (rst_n && upd_out_valid && wr_upd_ready) begin
      expect_t want;
      if (expected.size() == 0) $fatal(1, "unexpected transfer, meta %h", upd_out_meta);
      want = expected.pop_front();
      if (upd_out_meta !== want.meta)
        $fatal(1, "meta kind %0d domain %0d entry %0d, expected kind %0d domain %0d entry %0d",
               upd_out_meta[RM_KIND_LSB+:KIND_W], upd_out_meta[RM_DOMAIN_LSB+:DOMAIN_W],
               upd_out_meta[RM_ENTRY_LSB+:IDX_ENTRY_W], want.meta[RM_KIND_LSB+:KIND_W],
               want.meta[RM_DOMAIN_LSB+:DOMAIN_W], want.meta[RM_ENTRY_LSB+:IDX_ENTRY_W]);
      if (upd_out_index !== want.index || upd_out_last !== want.last)
        $fatal(1, "index %0d last %b, expected %0d %b", upd_out_index, upd_out_last, want.index, want.last);
      if (want.check_data) begin
        for (int e = 0; e < UPD_LANES; e++) begin
          if (upd_out_data[e*FP_W+:FP_W] !== want.data[e*FP_W+:FP_W])
            $fatal(1, "domain %0d entry %0d element %0d: got %h, expected %h", want.meta[RM_DOMAIN_LSB+:DOMAIN_W],
                   want.meta[RM_ENTRY_LSB+:IDX_ENTRY_W], int'(want.index) * UPD_LANES + e,
                   upd_out_data[e*FP_W+:FP_W], want.data[e*FP_W+:FP_W]);
        end
      end
      if (want.check_state && upd_out_state !== want.state)
        $fatal(1, "domain %0d entry %0d: state %h, expected %h", want.meta[RM_DOMAIN_LSB+:DOMAIN_W],
               want.meta[RM_ENTRY_LSB+:IDX_ENTRY_W], upd_out_state, want.state);
      out_seen++;
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      rate_outs++;
    end
  end

  task automatic drain();
    int waited = 0;
    while (expected.size() != 0 || items.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) $fatal(1, "drain timeout, %0d transfers missing", expected.size());
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (upd_out_valid !== 1'b0 || upd_chunk_ready !== 1'b0) $fatal(1, "outputs active in reset");
    end
    rst_n = 1'b1;
  endtask

  // Random traffic over several domains, one item at a time from a random one
  task automatic random_phase(string name, int count, int fault_pct);
    int domains[TEST_DOMAINS] = '{0, 3, 5, 7};
    for (int k = 0; k < count; k++) next_item(domains[$urandom_range(0, TEST_DOMAINS - 1)], fault_pct);
    send_items();
    drain();
    $display("phase %s done, %0d transfers checked", name, out_seen);
  endtask

  // Back-to-back FP32 rows of one bag with the output always ready must
  // leave at one line per cycle once the first one is out
  task automatic rate_phase(string name, bit adagrad);
    int domain = 2;
    longint span;
    reset_streams();
    new_job(domain, 0, adagrad, RATE_DIM, FMT_FP32, MODE_SUM, 1);
    add_grad(domain, 0, RATE_ROWS, 0);
    for (int r = 0; r < RATE_ROWS; r++) add_row(domain, 0);
    add_marker(domain, 0, KIND_END);
    valid_pct = 100;
    ready_pct = 100;
    repeat (5) @(negedge clk);
    first_out = -1;
    rate_outs = 0;
    send_items();
    drain();
    span = last_out - first_out + 1;
    $display("phase %s: %0d transfers in %0d cycles", name, rate_outs, span);
    if (span != rate_outs) $fatal(1, "%s: %0d transfers took %0d cycles", name, rate_outs, span);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(32'h0DD5_0000 ^ seed);
    dfetch_job_valid = 1'b0;
    idx_job_ready = 1'b0;
    dfetch_job_jslot = '0;
    dfetch_job_lr = '0;
    dfetch_job_eps = '0;
    wr_upd_ready = 1'b0;
    idle_inputs();
    reset_streams();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    rate_phase("rate_sgd", 0);
    rate_phase("rate_adagrad", 1);

    valid_pct = 100;
    ready_pct = 100;
    reset_streams();
    random_phase("open", RANDOM_ITEMS, 0);

    valid_pct = 70;
    ready_pct = 40;
    reset_streams();
    random_phase("backpressure", RANDOM_ITEMS, 2);

    valid_pct = 90;
    ready_pct = 8;
    reset_streams();
    random_phase("slow_writer", RANDOM_ITEMS / 2, 1);

    // Reset with rows inside, then traffic from the first cycle after it
    valid_pct = 100;
    ready_pct = 5;
    reset_streams();
    for (int k = 0; k < 200; k++) next_item(k % 2 == 0 ? 1 : 6, 0);
    send_items();
    repeat ($urandom_range(5, 40)) @(posedge clk);
    if (expected.size() == 0) $fatal(1, "reset test found the unit empty");
    do_reset(3);
    expected.delete();
    reset_streams();
    ready_pct = 60;
    random_phase("after_reset", RANDOM_ITEMS / 2, 1);

    // Reset while chunks are being sent and rows are inside
    valid_pct = 90;
    ready_pct = 50;
    reset_streams();
    for (int k = 0; k < 400; k++) next_item(k % 3, 1);
    fork
      send_items();
      begin
        repeat ($urandom_range(300, 1200)) @(posedge clk);
        stop_driver = 1;
      end
    join_any
    disable fork;
    if (items.size() == 0 || expected.size() == 0) $fatal(1, "mid-stream reset came after the stream ended");
    do_reset(2);
    items.delete();
    expected.delete();
    stop_driver = 0;
    dfetch_job_valid = 1'b0;
    idle_inputs();
    reset_streams();
    random_phase("after_mid_reset", RANDOM_ITEMS / 4, 1);

    $display("checked %0d transfers", out_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
