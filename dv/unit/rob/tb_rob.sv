// Unit test of emp_rob against a per-domain reference model of the row stream.
module tb_rob;

  `include "emp_defs.vh"

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NUM_RANDOM_ITEMS = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Reset is asserted as an edge so that the asynchronous reset takes hold at once
  initial #1 rst_n = 1'b0;

  // DUT ports
  logic                     sched_row_valid;
  logic                     rob_row_ready;
  logic [RM_W-1:0]          sched_row_meta;
  logic [ADDR_W-1:0]        sched_row_addr;
  logic [ROW_LINES_W-1:0]   sched_row_split;
  logic                     rob_burst_valid;
  logic                     rdq_burst_ready;
  logic [DOMAIN_W-1:0]      rob_burst_domain;
  logic [ADDR_W-1:0]        rob_burst_addr;
  logic [BURST_BEATS_W-1:0] rob_burst_beats;
  logic [TAG_W-1:0]         rdq_burst_tag;
  logic [LINE_BITS-1:0]     rdq_r_data;
  logic                     rdq_r_err;
  logic                     rdq_rob_valid;
  logic [TAG_W-1:0]         rdq_rob_tag;
  logic                     rdq_rob_last;
  logic                     rob_line_free_valid;
  logic [DOMAIN_W-1:0]      rob_line_free_domain;
  logic                     rob_stop_valid;
  logic [JSLOT_W-1:0]       rob_stop_jslot;
  logic                     rob_line_valid;
  logic                     deq_line_ready;
  logic [LINE_BITS-1:0]     rob_line_data;
  logic [RM_W-1:0]          rob_line_meta;
  logic                     rob_line_first;
  logic                     rob_line_last;
  logic                     rob_line_sb;

  emp_rob dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_row_valid      (sched_row_valid),
      .rob_row_ready        (rob_row_ready),
      .sched_row_meta       (sched_row_meta),
      .sched_row_addr       (sched_row_addr),
      .sched_row_split      (sched_row_split),
      .rob_burst_valid      (rob_burst_valid),
      .rdq_burst_ready      (rdq_burst_ready),
      .rob_burst_domain     (rob_burst_domain),
      .rob_burst_addr       (rob_burst_addr),
      .rob_burst_beats      (rob_burst_beats),
      .rdq_burst_tag        (rdq_burst_tag),
      .rdq_r_data           (rdq_r_data),
      .rdq_r_err            (rdq_r_err),
      .rdq_rob_valid        (rdq_rob_valid),
      .rdq_rob_tag          (rdq_rob_tag),
      .rdq_rob_last         (rdq_rob_last),
      .rob_line_free_valid  (rob_line_free_valid),
      .rob_line_free_domain (rob_line_free_domain),
      .rob_stop_valid       (rob_stop_valid),
      .rob_stop_jslot       (rob_stop_jslot),
      .rob_line_valid       (rob_line_valid),
      .deq_line_ready       (deq_line_ready),
      .rob_line_data        (rob_line_data),
      .rob_line_meta        (rob_line_meta),
      .rob_line_first       (rob_line_first),
      .rob_line_last        (rob_line_last),
      .rob_line_sb          (rob_line_sb)
  );

  // Memory contents and meta words

  function automatic logic [LINE_BITS-1:0] mem_line(input longint unsigned line_addr);
    logic [LINE_BITS-1:0] v;
    logic [31:0] x;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      x = line_addr[37:6] * 32'h9E37_79B1 ^ (w * 32'h85EB_CA6B) ^ line_addr[47:38];
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      v[w*32 +: 32] = x;
    end
    return v;
  endfunction

  function automatic logic [RM_W-1:0] make_meta(input int kind, input int jslot, input int domain,
                                                input int bag, input int dim, input int fmt,
                                                input int skip, input int nlines, input int code,
                                                input longint unsigned detail);
    logic [RM_W-1:0] m;
    m = '0;
    m[RM_KIND_LSB +: KIND_W]        = kind[KIND_W-1:0];
    m[RM_JSLOT_LSB +: JSLOT_W]      = jslot[JSLOT_W-1:0];
    m[RM_DOMAIN_LSB +: DOMAIN_W]    = domain[DOMAIN_W-1:0];
    m[RM_BAG_LSB +: BAG_W]          = bag[BAG_W-1:0];
    m[RM_LEN_LSB +: LEN_W]          = $urandom_range(1, 40);
    m[RM_PART_LSB +: 2]             = $urandom_range(0, 3);
    m[RM_FIRST_BIT]                 = $urandom_range(0, 1);
    m[RM_LAST_BIT]                  = $urandom_range(0, 1);
    m[RM_WEIGHT_LSB +: FP_W]        = $urandom;
    m[RM_DIM_LSB +: DIM_W]          = dim[DIM_W-1:0];
    m[RM_FMT_LSB +: FMT_W]          = fmt[FMT_W-1:0];
    m[RM_MODE_LSB +: MODE_W]        = $urandom_range(0, 3);
    m[RM_SKIP_LSB +: 4]             = skip[3:0];
    m[RM_NLINES_LSB +: ROW_LINES_W] = nlines[ROW_LINES_W-1:0];
    m[RM_CODE_LSB +: CODE_W]        = code[CODE_W-1:0];
    m[RM_DETAIL_LSB +: DETAIL_W]    = detail;
    return m;
  endfunction

  // Reference model

  typedef struct {
    logic [RM_W-1:0]      meta;
    longint unsigned      addr;
    int                   split;
    int                   lines;
    int                   domain;
  } grant_t;

  typedef struct {
    logic [LINE_BITS-1:0] data;
    bit                   check_data;
    logic [RM_W-1:0]      meta;
    bit                   first;
    bit                   last;
    bit                   sb;
  } line_t;

  typedef struct {
    int                   domain;
    longint unsigned      addr;
    int                   beats;
    int                   err_beat;
  } burst_t;

  grant_t grant_q[$];
  burst_t burst_exp_q[$];
  line_t  line_exp_q[NUM_DOMAINS][$];
  bit     model_cancel[NUM_JSLOTS];
  int     stop_exp[NUM_JSLOTS];
  int     lines_held[NUM_DOMAINS];
  int     lines_total;

  int     items_released;
  int     lines_released;
  int     faults_seen;
  int     drops_modelled;
  int     sb_lines_seen;

  // Expected lines of one granted item, in the domain's own order
  task automatic model_item(input logic [RM_W-1:0] meta, input longint unsigned addr, input int err_beat);
    int kind;
    int jslot;
    int domain;
    int nlines;
    int fmt;
    int dim;
    int skip;
    int sb_ofs;
    int sb_a;
    int sb_b;
    longint unsigned laddr;
    line_t l;
    kind   = meta[RM_KIND_LSB +: KIND_W];
    jslot  = meta[RM_JSLOT_LSB +: JSLOT_W];
    domain = meta[RM_DOMAIN_LSB +: DOMAIN_W];
    nlines = meta[RM_NLINES_LSB +: ROW_LINES_W];
    fmt    = meta[RM_FMT_LSB +: FMT_W];
    dim    = meta[RM_DIM_LSB +: DIM_W];
    skip   = meta[RM_SKIP_LSB +: 4];
    laddr  = addr & ~64'h3F;
    l.check_data = 1'b0;
    l.data = '0;
    l.sb = 1'b0;
    l.first = 1'b1;
    l.last = 1'b1;
    l.meta = meta;
    if (model_cancel[jslot] && kind != KIND_END) begin
      drops_modelled++;
      return;
    end
    if (kind == KIND_END) begin
      model_cancel[jslot] = 1'b0;
      line_exp_q[domain].push_back(l);
    end else if (kind == KIND_FAULT) begin
      model_cancel[jslot] = 1'b1;
      stop_exp[jslot]++;
      line_exp_q[domain].push_back(l);
    end else if (kind == KIND_ROW && err_beat >= 0) begin
      model_cancel[jslot] = 1'b1;
      stop_exp[jslot]++;
      l.meta[RM_KIND_LSB +: KIND_W] = KIND_FAULT;
      l.meta[RM_CODE_LSB +: CODE_W] = CODE_ROW_READ;
      line_exp_q[domain].push_back(l);
    end else if (kind == KIND_ROW) begin
      if (fmt == FMT_INT8) begin
        sb_ofs = skip * 4 + dim;
        sb_a = sb_ofs / LINE_BYTES;
        sb_b = (sb_ofs + 7) / LINE_BYTES;
        l.first = 1'b0;
        l.last = 1'b0;
        l.sb = 1'b1;
        l.check_data = 1'b1;
        l.data = mem_line(laddr + sb_a * LINE_BYTES);
        line_exp_q[domain].push_back(l);
        if (sb_b != sb_a) begin
          l.data = mem_line(laddr + sb_b * LINE_BYTES);
          line_exp_q[domain].push_back(l);
        end
      end
      for (int k = 0; k < nlines; k++) begin
        l.sb = 1'b0;
        l.check_data = 1'b1;
        l.data = mem_line(laddr + k * LINE_BYTES);
        l.first = (k == 0);
        l.last = (k == nlines - 1);
        line_exp_q[domain].push_back(l);
      end
    end else begin
      line_exp_q[domain].push_back(l);
    end
  endtask

  // Row item: format, dimension and address give skip, nlines and split
  task automatic add_row(input int domain, input int jslot, input int fmt, input int dim,
                         input longint unsigned addr, input int err_beat);
    int row_bytes;
    int skip;
    int nlines;
    int split;
    longint unsigned laddr;
    longint unsigned page_end;
    grant_t gr;
    burst_t b;
    case (fmt)
      FMT_FP32: row_bytes = 4 * dim;
      FMT_INT8: row_bytes = dim + 8;
      default:  row_bytes = 2 * dim;
    endcase
    skip = (addr >> 2) & 15;
    nlines = (skip * 4 + row_bytes + LINE_BYTES - 1) / LINE_BYTES;
    laddr = addr & ~64'h3F;
    page_end = (laddr | 64'hFFF) + 1;
    split = int'((page_end - laddr) / LINE_BYTES);
    if (split > nlines) split = nlines;
    if (err_beat >= nlines) err_beat = nlines - 1;
    gr.meta = make_meta(KIND_ROW, jslot, domain, $urandom_range(0, 1000), dim, fmt, skip, nlines,
                        0, addr);
    gr.addr = addr;
    gr.split = split;
    gr.lines = nlines;
    gr.domain = domain;
    grant_q.push_back(gr);
    b.domain = domain;
    b.addr = laddr;
    b.beats = split;
    b.err_beat = err_beat;
    burst_exp_q.push_back(b);
    if (split < nlines) begin
      b.addr = laddr + split * LINE_BYTES;
      b.beats = nlines - split;
      b.err_beat = err_beat - split;
      burst_exp_q.push_back(b);
    end
    model_item(gr.meta, addr, err_beat);
  endtask

  task automatic add_marker(input int domain, input int jslot, input int kind);
    grant_t gr;
    gr.meta = make_meta(kind, jslot, domain, $urandom_range(0, 1000), 8 * $urandom_range(1, 64),
                        $urandom_range(0, 3), $urandom_range(0, 15), $urandom_range(0, 33),
                        (kind == KIND_FAULT) ? CODE_INDEX_OOB : 0, {$urandom, $urandom});
    gr.addr = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFC;
    gr.split = $urandom_range(0, 33);
    gr.lines = 1;
    gr.domain = domain;
    grant_q.push_back(gr);
    model_item(gr.meta, gr.addr, -1);
  endtask

  function automatic longint unsigned random_row_addr();
    longint unsigned a;
    a = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFFC;
    // Land near a 4 KB boundary a quarter of the time
    if ($urandom_range(0, 3) == 0) a = (a | 64'hFFF) - 4 * $urandom_range(0, 200);
    return a;
  endfunction

  // Grant driver (stands in for emp_sched, including its line count)

  int grant_hold_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_row_valid <= 1'b0;
      sched_row_meta  <= '0;
      sched_row_addr  <= '0;
      sched_row_split <= '0;
    end else begin
      if (sched_row_valid && rob_row_ready) begin
        sched_row_valid <= 1'b0;
      end
      if ((!sched_row_valid || rob_row_ready) && grant_q.size() > 0 &&
          lines_total + grant_q[0].lines <= ROB_LINES && $urandom_range(0, 99) >= grant_hold_pct) begin
        sched_row_valid <= 1'b1;
        sched_row_meta  <= grant_q[0].meta;
        sched_row_addr  <= grant_q[0].addr;
        sched_row_split <= grant_q[0].split;
        lines_held[grant_q[0].domain] += grant_q[0].lines;
        lines_total += grant_q[0].lines;
        void'(grant_q.pop_front());
      end
    end
  end

  // Read queue model: tags, out-of-order beats, error injection

  typedef struct {
    longint unsigned addr;
    int              beats;
    int              sent;
    int              err_beat;
    int              age;
  } tag_t;

  tag_t tags[NUM_TAGS];
  bit   tag_busy[NUM_TAGS];
  int   tag_free_cycle[NUM_TAGS];
  int   cycle;
  int   burst_ready_pct;
  int   beat_pct;
  int   pick_tag;

  function automatic int find_free_tag();
    int start;
    start = $urandom_range(0, NUM_TAGS - 1);
    for (int k = 0; k < NUM_TAGS; k++) begin
      int t;
      t = (start + k) % NUM_TAGS;
      if (!tag_busy[t] && tag_free_cycle[t] < cycle) return t;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rdq_burst_ready <= 1'b0;
      rdq_burst_tag   <= '0;
      rdq_rob_valid   <= 1'b0;
      rdq_rob_tag     <= '0;
      rdq_rob_last    <= 1'b0;
      rdq_r_err       <= 1'b0;
      rdq_r_data      <= '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_busy[t] = 1'b0;
        tag_free_cycle[t] = 0;
      end
    end else begin
      // Burst handshake
      if (rob_burst_valid && rdq_burst_ready) begin
        burst_t e;
        int t;
        t = rdq_burst_tag;
        if (burst_exp_q.size() == 0) $fatal(1, "unexpected burst at %h", rob_burst_addr);
        e = burst_exp_q.pop_front();
        if (rob_burst_addr != e.addr[ADDR_W-1:0] || rob_burst_beats != e.beats || rob_burst_domain != e.domain)
          $fatal(1, "burst mismatch: got addr %h beats %0d domain %0d, expected %h %0d %0d",
                 rob_burst_addr, rob_burst_beats, rob_burst_domain, e.addr, e.beats, e.domain);
        tag_busy[t] = 1'b1;
        tags[t].addr = e.addr;
        tags[t].beats = e.beats;
        tags[t].sent = 0;
        tags[t].err_beat = e.err_beat;
        tags[t].age = 0;
      end
      for (int t = 0; t < NUM_TAGS; t++) if (tag_busy[t]) tags[t].age++;

      // Offer the next tag
      pick_tag = find_free_tag();
      rdq_burst_ready <= (pick_tag >= 0) && ($urandom_range(0, 99) < burst_ready_pct);
      rdq_burst_tag   <= (pick_tag >= 0) ? pick_tag[TAG_W-1:0] : '0;

      // One beat of a random busy tag
      rdq_rob_valid <= 1'b0;
      if ($urandom_range(0, 99) < beat_pct) begin
        int start;
        start = $urandom_range(0, NUM_TAGS - 1);
        for (int k = 0; k < NUM_TAGS; k++) begin
          int t;
          t = (start + k) % NUM_TAGS;
          if (tag_busy[t] && tags[t].age > 1) begin
            rdq_rob_valid <= 1'b1;
            rdq_rob_tag   <= t[TAG_W-1:0];
            rdq_r_data    <= mem_line(tags[t].addr + tags[t].sent * LINE_BYTES);
            rdq_r_err     <= (tags[t].sent == tags[t].err_beat);
            rdq_rob_last  <= (tags[t].sent == tags[t].beats - 1);
            tags[t].sent++;
            if (tags[t].sent == tags[t].beats) begin
              tag_busy[t] = 1'b0;
              tag_free_cycle[t] = cycle + 1;
            end
            break;
          end
        end
      end
    end
  end

  // Line sink and checks

  int  line_ready_pct;
  bit  mid_item;
  int  mid_domain;
  int  release_log[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      deq_line_ready <= 1'b0;
      mid_item = 1'b0;
    end else begin
      deq_line_ready <= ($urandom_range(0, 99) < line_ready_pct);
      if (rob_line_valid && deq_line_ready) begin
        line_t e;
        int d;
        d = rob_line_meta[RM_DOMAIN_LSB +: DOMAIN_W];
        if (mid_item && d != mid_domain) $fatal(1, "lines of two items interleaved (domain %0d inside %0d)", d, mid_domain);
        if (line_exp_q[d].size() == 0) $fatal(1, "unexpected line for domain %0d", d);
        e = line_exp_q[d].pop_front();
        if (rob_line_meta !== e.meta)
          $fatal(1, "domain %0d meta mismatch: got %h expected %h", d, rob_line_meta, e.meta);
        if (rob_line_first !== e.first || rob_line_last !== e.last || rob_line_sb !== e.sb)
          $fatal(1, "domain %0d flags mismatch: got first %b last %b sb %b, expected %b %b %b",
                 d, rob_line_first, rob_line_last, rob_line_sb, e.first, e.last, e.sb);
        if (e.check_data && rob_line_data !== e.data)
          $fatal(1, "domain %0d data mismatch", d);
        if (!mid_item) release_log.push_back(d);
        mid_item = !rob_line_last;
        mid_domain = d;
        lines_released++;
        if (rob_line_sb) sb_lines_seen++;
        if (rob_line_last) begin
          items_released++;
          if (rob_line_meta[RM_KIND_LSB +: KIND_W] == KIND_FAULT) faults_seen++;
        end
      end
    end
  end

  // Line returns and stops
  always @(posedge clk) begin
    if (rst_n) begin
      if (rob_line_free_valid) begin
        lines_held[rob_line_free_domain]--;
        lines_total--;
        if (lines_held[rob_line_free_domain] < 0)
          $fatal(1, "domain %0d freed more lines than it was granted", rob_line_free_domain);
      end
      if (rob_stop_valid) begin
        if (stop_exp[rob_stop_jslot] == 0) $fatal(1, "unexpected stop for job slot %0d", rob_stop_jslot);
        stop_exp[rob_stop_jslot]--;
      end
    end
  end

  // Nothing moves while in reset
  always @(posedge clk) begin
    if (!rst_n && (rob_row_ready || rob_burst_valid || rob_line_valid || rob_line_free_valid || rob_stop_valid))
      $fatal(1, "handshake offered in reset");
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no completion after %0d cycles", cycle);
  end

  // Sequences

  function automatic bit all_done();
    if (grant_q.size() != 0 || burst_exp_q.size() != 0 || sched_row_valid) return 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (line_exp_q[d].size() != 0 || lines_held[d] != 0) return 1'b0;
    end
    for (int t = 0; t < NUM_TAGS; t++) if (tag_busy[t]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_done();
    while (!all_done()) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!all_done()) $fatal(1, "traffic after drain");
    for (int j = 0; j < NUM_JSLOTS; j++) begin
      if (stop_exp[j] != 0) $fatal(1, "job slot %0d missed %0d stop pulses", j, stop_exp[j]);
    end
  endtask

  task automatic clear_model();
    grant_q.delete();
    burst_exp_q.delete();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      line_exp_q[d].delete();
      lines_held[d] = 0;
    end
    for (int j = 0; j < NUM_JSLOTS; j++) begin
      model_cancel[j] = 1'b0;
      stop_exp[j] = 0;
    end
    lines_total = 0;
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
  endtask

  // Job slot of queue q and sequence s; queue q belongs to domain q mod 8
  function automatic int jslot_of(input int queue, input int seq);
    return queue * JOBS_PER_QUEUE + seq;
  endfunction

  int job_seq[NUM_QUEUES];
  int job_items_left[NUM_QUEUES];

  // One random item of a random queue; every job closes with END
  task automatic random_item(input int err_pct, input int fault_pct);
    int q;
    int d;
    int js;
    int r;
    int fmt;
    int dim;
    q = $urandom_range(0, NUM_QUEUES - 1);
    d = q % NUM_DOMAINS;
    js = jslot_of(q, job_seq[q]);
    if (job_items_left[q] == 0) begin
      add_marker(d, js, KIND_END);
      job_seq[q] = (job_seq[q] + 1) % JOBS_PER_QUEUE;
      job_items_left[q] = $urandom_range(1, 30);
      return;
    end
    job_items_left[q]--;
    r = $urandom_range(0, 99);
    if (r < fault_pct) begin
      add_marker(d, js, KIND_FAULT);
    end else if (r < fault_pct + 5) begin
      add_marker(d, js, KIND_ZERO);
    end else if (r < fault_pct + 10) begin
      add_marker(d, js, KIND_EMPTY);
    end else begin
      fmt = $urandom_range(0, 3);
      dim = 8 * $urandom_range(1, (fmt == FMT_FP32 || $urandom_range(0, 3) == 0) ? 64 : 20);
      add_row(d, js, fmt, dim, random_row_addr(),
              ($urandom_range(0, 99) < err_pct) ? $urandom_range(0, 32) : -1);
    end
  endtask

  task automatic close_jobs();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      add_marker(q % NUM_DOMAINS, jslot_of(q, job_seq[q]), KIND_END);
      job_seq[q] = (job_seq[q] + 1) % JOBS_PER_QUEUE;
      job_items_left[q] = $urandom_range(1, 30);
    end
  endtask

  task automatic set_rates(input int grant_hold, input int burst_ready, input int beat, input int line_ready);
    grant_hold_pct = grant_hold;
    burst_ready_pct = burst_ready;
    beat_pct = beat;
    line_ready_pct = line_ready;
  endtask

  initial begin
    longint unsigned base;
    int first_log;
    int rr_seen[$];

    void'($urandom(32'h5EED_0A0B));
    cycle = 0;
    lines_total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      job_seq[q] = 0;
      job_items_left[q] = $urandom_range(1, 30);
    end
    set_rates(0, 100, 100, 100);
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Directed: INT8, stride 76, dim 64, index 5 (scale and bias span two lines)
    base = 64'h0000_1234_5000;
    add_row(2, jslot_of(2, 0), FMT_INT8, 64, base + 5 * 76, -1);
    // Scale and bias in one line, and at the start of a line
    add_row(2, jslot_of(2, 0), FMT_INT8, 64, base + 4 * 76, -1);
    add_row(2, jslot_of(2, 0), FMT_INT8, 128, base + 64 * 9 + 56, -1);
    add_marker(2, jslot_of(2, 0), KIND_END);
    wait_done();
    if (sb_lines_seen != 4) $fatal(1, "expected 4 scale and bias lines, saw %0d", sb_lines_seen);

    // Directed: SLVERR on the third beat of a four-beat row, then the job is dropped up to END
    add_row(3, jslot_of(3, 1), FMT_BF16, 128, base + 64 * 20, -1);
    add_row(3, jslot_of(3, 1), FMT_BF16, 128, base + 64 * 40, 2);
    add_row(3, jslot_of(3, 1), FMT_BF16, 128, base + 64 * 60, -1);
    add_row(3, jslot_of(3, 1), FMT_BF16, 128, base + 64 * 80, 1);
    add_marker(3, jslot_of(3, 1), KIND_FAULT);
    add_marker(3, jslot_of(3, 1), KIND_ZERO);
    add_marker(3, jslot_of(3, 1), KIND_END);
    add_row(3, jslot_of(3, 2), FMT_BF16, 128, base + 64 * 100, -1);
    add_marker(3, jslot_of(3, 2), KIND_END);
    // A FAULT from the index stream, the same on another domain
    add_row(5, jslot_of(5, 0), FMT_FP16, 24, base + 64 * 130 + 12, -1);
    add_marker(5, jslot_of(5, 0), KIND_FAULT);
    add_row(5, jslot_of(5, 0), FMT_FP16, 24, base + 64 * 140 + 12, 0);
    add_marker(5, jslot_of(5, 0), KIND_END);
    // A row split at a 4 KB boundary with an error in its second burst
    add_row(6, jslot_of(6, 3), FMT_FP32, 512, base + 64'hFC0 - 8, 5);
    add_marker(6, jslot_of(6, 3), KIND_END);
    add_row(6, jslot_of(6, 0), FMT_FP32, 512, base + 64'h2FC0 - 8, -1);
    add_marker(6, jslot_of(6, 0), KIND_END);
    wait_done();
    if (faults_seen != 3) $fatal(1, "expected 3 FAULT items, saw %0d", faults_seen);

    // Directed: round robin between ready domains while the sink is stalled
    set_rates(0, 100, 100, 0);
    for (int k = 0; k < 12; k++) add_marker(0, jslot_of(0, 1), KIND_EMPTY);
    for (int d = 4; d >= 1; d--) begin
      for (int k = 0; k < 3; k++) add_marker(d, jslot_of(d, 1), KIND_EMPTY);
    end
    while (grant_q.size() != 0 || sched_row_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    first_log = release_log.size();
    set_rates(0, 100, 100, 100);
    for (int d = 0; d <= 4; d++) add_marker(d, jslot_of(d, 1), KIND_END);
    wait_done();
    for (int k = first_log; k < release_log.size(); k++) begin
      if (release_log[k] != 0) rr_seen.push_back(release_log[k]);
    end
    for (int k = 0; k < 12; k++) begin
      if (rr_seen[k] != (k % 4) + 1)
        $fatal(1, "release order is not round robin: item %0d from domain %0d", k, rr_seen[k]);
    end

    // Random traffic with backpressure everywhere
    set_rates(20, 70, 80, 60);
    for (int k = 0; k < NUM_RANDOM_ITEMS; k++) random_item(4, 2);
    close_jobs();
    wait_done();

    // Full speed, no backpressure
    set_rates(0, 100, 100, 100);
    for (int k = 0; k < NUM_RANDOM_ITEMS / 2; k++) random_item(2, 1);
    close_jobs();
    wait_done();

    // Slow sink: the buffer fills and grants wait for lines
    set_rates(0, 100, 100, 15);
    for (int k = 0; k < NUM_RANDOM_ITEMS / 3; k++) random_item(2, 1);
    close_jobs();
    wait_done();

    // Reset in the middle of traffic, then an item in the first cycle after reset
    set_rates(10, 80, 70, 70);
    for (int k = 0; k < NUM_RANDOM_ITEMS; k++) random_item(4, 2);
    repeat (3000) @(posedge clk);
    do_reset(3);
    for (int q = 0; q < NUM_QUEUES; q++) job_items_left[q] = $urandom_range(1, 30);
    set_rates(0, 100, 100, 100);
    add_row(1, jslot_of(1, 0), FMT_BF16, 64, base + 64 * 7, -1);
    add_marker(1, jslot_of(1, 0), KIND_END);
    set_rates(20, 70, 80, 60);
    for (int k = 0; k < NUM_RANDOM_ITEMS / 2; k++) random_item(4, 2);
    close_jobs();
    wait_done();

    $display("released %0d items, %0d lines, %0d faults, %0d items dropped in the model",
             items_released, lines_released, faults_seen, drops_modelled);
    $display("TEST PASSED");
    $finish;
  end

endmodule
