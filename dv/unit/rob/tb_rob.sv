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
  logic                     rob_lookup_valid;
  logic                     cache_lookup_ready;
  logic [DOMAIN_W-1:0]      rob_lookup_domain;
  logic [JSLOT_W-1:0]       rob_lookup_jslot;
  logic [SLOT_W-1:0]        rob_lookup_slot;
  logic [LINE_ADDR_W-1:0]   rob_lookup_laddr;
  logic [LINE_ID_W-1:0]     rob_lookup_line;
  logic [LINE_ID_W-1:0]     rob_lookup_row;
  logic                     cache_rd_valid;
  logic                     rob_cache_rd_ready;
  logic [DOMAIN_W-1:0]      cache_rd_domain;
  logic [LINE_ADDR_W-1:0]   cache_rd_laddr;
  logic [LINE_ID_W-1:0]     cache_rd_line;
  logic [LINE_ID_W-1:0]     cache_rd_row;
  logic                     cache_rd_fill;
  logic [MSHR_W-1:0]        cache_rd_mshr;
  logic                     rob_fill_valid;
  logic [MSHR_W-1:0]        rob_fill_mshr;
  logic                     rob_fill_err;
  logic [LINE_BITS-1:0]     rob_fill_data;
  logic                     cache_wr_valid;
  logic                     rob_cache_wr_ready;
  logic [LINE_ID_W-1:0]     cache_wr_line;
  logic [LINE_ID_W-1:0]     cache_wr_row;
  logic                     cache_wr_err;
  logic [LINE_BITS-1:0]     cache_wr_data;
  logic                     rob_bag_valid;
  logic [DOMAIN_W-1:0]      rob_bag_domain;
  logic [JSLOT_W-1:0]       rob_bag_jslot;
  logic [DIM_W-1:0]         rob_bag_dim;
  logic [NUM_DOMAINS-1:0]   wr_d_room;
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
  logic                     rob_ent_free_valid;
  logic [ENT_W-1:0]         rob_ent_free_idx;
  logic [NUM_QUEUES-1:0]    wr_q_uroom;
  logic                     rob_urow_valid;
  logic [JSLOT_W-1:0]       rob_urow_jslot;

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
      .rob_lookup_valid     (rob_lookup_valid),
      .cache_lookup_ready   (cache_lookup_ready),
      .rob_lookup_domain    (rob_lookup_domain),
      .rob_lookup_jslot     (rob_lookup_jslot),
      .rob_lookup_slot      (rob_lookup_slot),
      .rob_lookup_laddr     (rob_lookup_laddr),
      .rob_lookup_line      (rob_lookup_line),
      .rob_lookup_row       (rob_lookup_row),
      .cache_rd_valid       (cache_rd_valid),
      .rob_cache_rd_ready   (rob_cache_rd_ready),
      .cache_rd_domain      (cache_rd_domain),
      .cache_rd_laddr       (cache_rd_laddr),
      .cache_rd_line        (cache_rd_line),
      .cache_rd_row         (cache_rd_row),
      .cache_rd_fill        (cache_rd_fill),
      .cache_rd_mshr        (cache_rd_mshr),
      .rob_fill_valid       (rob_fill_valid),
      .rob_fill_mshr        (rob_fill_mshr),
      .rob_fill_err         (rob_fill_err),
      .rob_fill_data        (rob_fill_data),
      .cache_wr_valid       (cache_wr_valid),
      .rob_cache_wr_ready   (rob_cache_wr_ready),
      .cache_wr_line        (cache_wr_line),
      .cache_wr_row         (cache_wr_row),
      .cache_wr_err         (cache_wr_err),
      .cache_wr_data        (cache_wr_data),
      .rob_line_free_valid  (rob_line_free_valid),
      .rob_line_free_domain (rob_line_free_domain),
      .rob_stop_valid       (rob_stop_valid),
      .rob_stop_jslot       (rob_stop_jslot),
      .rob_bag_valid        (rob_bag_valid),
      .rob_bag_domain       (rob_bag_domain),
      .rob_bag_jslot        (rob_bag_jslot),
      .rob_bag_dim          (rob_bag_dim),
      .wr_d_room            (wr_d_room),
      .rob_line_valid       (rob_line_valid),
      .deq_line_ready       (deq_line_ready),
      .rob_line_data        (rob_line_data),
      .rob_line_meta        (rob_line_meta),
      .rob_line_first       (rob_line_first),
      .rob_line_last        (rob_line_last),
      .rob_line_sb          (rob_line_sb),
      .rob_ent_free_valid   (rob_ent_free_valid),
      .rob_ent_free_idx     (rob_ent_free_idx),
      .wr_q_uroom           (wr_q_uroom),
      .rob_urow_valid       (rob_urow_valid),
      .rob_urow_jslot       (rob_urow_jslot)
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
    m[RM_SLOT_LSB +: SLOT_W]        = $urandom_range(0, SLOTS_PER_DOMAIN - 1);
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

  typedef struct {
    int                   jslot;
    int                   dim;
  } bag_t;

  grant_t grant_q[$];
  burst_t burst_exp_q[$];
  bag_t   bag_exp_q[NUM_DOMAINS][$];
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

  // Update jobs: row pulses expected per domain, entry frees expected per
  // entry, and entries held from grant to free or release
  int     urow_exp_q[NUM_DOMAINS][$];
  int     ent_free_exp[NUM_ENTS];
  bit     ent_busy[NUM_ENTS];
  int     next_ent;
  int     grads_released;
  int     upds_released;
  int     state_lines_seen;
  int     upd_faults_seen[2];
  int     ent_frees_seen;
  int     urows_seen;

  // Expected lines of one granted item, in the domain's own order
  task automatic model_item(input logic [RM_W-1:0] meta, input longint unsigned addr, input bit row_err);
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
    int ent;
    bit upd;
    bit reads;
    longint unsigned laddr;
    line_t l;
    kind   = meta[RM_KIND_LSB +: KIND_W];
    upd    = meta[RM_UPD_BIT];
    ent    = meta[RM_ENT_LSB +: ENT_W];
    reads  = (kind == KIND_ROW || kind == KIND_GRAD || kind == KIND_UPD);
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
      if (kind == KIND_UPD) ent_free_exp[ent]++;
      return;
    end
    if (!upd && (kind == KIND_EMPTY ||
                 ((kind == KIND_ROW || kind == KIND_ZERO) && meta[RM_FIRST_BIT] && meta[RM_PART_LSB +: 2] == 0))) begin
      bag_t b;
      b.jslot = jslot;
      b.dim = dim;
      bag_exp_q[domain].push_back(b);
    end
    if (kind == KIND_END) begin
      model_cancel[jslot] = 1'b0;
      line_exp_q[domain].push_back(l);
    end else if (kind == KIND_FAULT) begin
      model_cancel[jslot] = 1'b1;
      stop_exp[jslot]++;
      line_exp_q[domain].push_back(l);
    end else if (reads && row_err) begin
      model_cancel[jslot] = 1'b1;
      stop_exp[jslot]++;
      l.meta[RM_KIND_LSB +: KIND_W] = KIND_FAULT;
      l.meta[RM_CODE_LSB +: CODE_W] = (kind == KIND_GRAD) ? CODE_ARRAY_READ : CODE_ROW_READ;
      if (kind == KIND_UPD) ent_free_exp[ent]++;
      line_exp_q[domain].push_back(l);
    end else if (reads) begin
      if (kind == KIND_UPD) urow_exp_q[domain].push_back(jslot);
      // The state word follows the row's data bytes and is 4-byte aligned
      if (kind == KIND_UPD && meta[RM_STATE_BIT]) begin
        sb_a = (skip * 4 + dim * ((fmt == FMT_FP32) ? 4 : 2)) / LINE_BYTES;
        l.first = 1'b0;
        l.last = 1'b0;
        l.sb = 1'b1;
        l.check_data = 1'b1;
        l.data = mem_line(laddr + sb_a * LINE_BYTES);
        line_exp_q[domain].push_back(l);
      end
      if (kind == KIND_ROW && fmt == FMT_INT8) begin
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
    model_item(gr.meta, addr, err_beat >= 0);
  endtask

  // Gradient or update row of an update job. A UPD with a state word covers
  // the word in its lines and takes the next update table entry in turn.
  task automatic add_upd_read(input int kind, input int domain, input int jslot, input int fmt, input int dim,
                              input bit state, input longint unsigned addr, input int err_beat);
    int row_bytes;
    int skip;
    int nlines;
    int split;
    longint unsigned laddr;
    longint unsigned page_end;
    grant_t gr;
    burst_t b;
    row_bytes = dim * ((fmt == FMT_FP32) ? 4 : 2) + (state ? 4 : 0);
    skip = (addr >> 2) & 15;
    nlines = (skip * 4 + row_bytes + LINE_BYTES - 1) / LINE_BYTES;
    laddr = addr & ~64'h3F;
    page_end = (laddr | 64'hFFF) + 1;
    split = int'((page_end - laddr) / LINE_BYTES);
    if (split > nlines) split = nlines;
    if (err_beat >= nlines) err_beat = nlines - 1;
    gr.meta = make_meta(kind, jslot, domain, $urandom_range(0, 1000), dim, fmt, skip, nlines, 0, addr);
    gr.meta[RM_UPD_BIT] = 1'b1;
    gr.meta[RM_STATE_BIT] = state;
    if (kind == KIND_UPD) begin
      gr.meta[RM_ENT_LSB +: ENT_W] = next_ent[ENT_W-1:0];
      next_ent = (next_ent + 1) % NUM_ENTS;
    end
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
    model_item(gr.meta, addr, err_beat >= 0);
  endtask

  task automatic add_grad(input int domain, input int jslot, input int dim, input longint unsigned addr,
                          input int err_beat);
    add_upd_read(KIND_GRAD, domain, jslot, FMT_GRAD, dim, 1'b0, addr, err_beat);
  endtask

  task automatic add_upd(input int domain, input int jslot, input int fmt, input int dim, input bit state,
                         input longint unsigned addr, input int err_beat);
    add_upd_read(KIND_UPD, domain, jslot, fmt, dim, state, addr, err_beat);
  endtask

  // Cacheable row: one planned cache answer per line, in lookup order
  localparam int ANS_HIT      = 0;
  localparam int ANS_UNCACHED = 1;
  localparam int ANS_FILL     = 2;
  localparam int ANS_ERR_WRITE = 3;

  typedef struct {
    int              answer;
    bit              err;
    longint unsigned laddr;
    int              domain;
    int              jslot;
    int              slot;
    int              index;
  } plan_t;

  plan_t plan_q[$];
  int    answer_pct[4];
  int    cache_err_pct;

  task automatic add_cached_row(input int domain, input int jslot, input int fmt, input int dim,
                                input longint unsigned addr);
    int row_bytes;
    int skip;
    int nlines;
    bit row_err;
    longint unsigned laddr;
    grant_t gr;
    case (fmt)
      FMT_FP32: row_bytes = 4 * dim;
      FMT_INT8: row_bytes = dim + 8;
      default:  row_bytes = 2 * dim;
    endcase
    skip = (addr >> 2) & 15;
    nlines = (skip * 4 + row_bytes + LINE_BYTES - 1) / LINE_BYTES;
    laddr = addr & ~64'h3F;
    gr.meta = make_meta(KIND_ROW, jslot, domain, $urandom_range(0, 1000), dim, fmt, skip, nlines,
                        0, addr);
    gr.meta[RM_CACHE_BIT] = 1'b1;
    // The split is ignored on the cache path
    gr.addr = addr;
    gr.split = $urandom_range(1, nlines);
    gr.lines = nlines;
    gr.domain = domain;
    grant_q.push_back(gr);
    row_err = 1'b0;
    for (int k = 0; k < nlines; k++) begin
      plan_t p;
      int r;
      r = $urandom_range(0, 99);
      if (r < answer_pct[ANS_HIT]) p.answer = ANS_HIT;
      else if (r < answer_pct[ANS_HIT] + answer_pct[ANS_UNCACHED]) p.answer = ANS_UNCACHED;
      else if (r < answer_pct[ANS_HIT] + answer_pct[ANS_UNCACHED] + answer_pct[ANS_FILL]) p.answer = ANS_FILL;
      else p.answer = ANS_ERR_WRITE;
      p.err = (p.answer == ANS_ERR_WRITE) ||
              (p.answer != ANS_HIT && $urandom_range(0, 99) < cache_err_pct);
      p.laddr = laddr + k * LINE_BYTES;
      p.domain = domain;
      p.jslot = jslot;
      p.slot = gr.meta[RM_SLOT_LSB +: SLOT_W];
      p.index = k;
      plan_q.push_back(p);
      row_err |= p.err;
    end
    model_item(gr.meta, addr, row_err);
  endtask

  // Addresses of cacheable rows come from a small table, so lines repeat and merge
  function automatic longint unsigned random_cached_addr();
    return 64'h0000_7700_0000 + 64'd76 * $urandom_range(0, 95);
  endfunction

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
    model_item(gr.meta, gr.addr, 1'b0);
  endtask

  task automatic add_upd_marker(input int domain, input int jslot, input int kind, input bit state);
    grant_t gr;
    gr.meta = make_meta(kind, jslot, domain, $urandom_range(0, 1000), 8 * $urandom_range(1, 64),
                        $urandom_range(0, 2), $urandom_range(0, 15), $urandom_range(0, 33),
                        (kind == KIND_FAULT) ? CODE_INDEX_OOB : 0, {$urandom, $urandom});
    gr.meta[RM_UPD_BIT] = 1'b1;
    gr.meta[RM_STATE_BIT] = state;
    gr.addr = {$urandom, $urandom} & 64'hFFFF_FFFF_FFFC;
    gr.split = $urandom_range(0, 33);
    gr.lines = 1;
    gr.domain = domain;
    grant_q.push_back(gr);
    model_item(gr.meta, gr.addr, 1'b0);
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
          lines_total + grant_q[0].lines <= ROB_LINES && $urandom_range(0, 99) >= grant_hold_pct &&
          !(grant_q[0].meta[RM_KIND_LSB +: KIND_W] == KIND_UPD && ent_busy[grant_q[0].meta[RM_ENT_LSB +: ENT_W]])) begin
        if (grant_q[0].meta[RM_KIND_LSB +: KIND_W] == KIND_UPD) ent_busy[grant_q[0].meta[RM_ENT_LSB +: ENT_W]] = 1'b1;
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

  // Cache responder: lookups get their planned answer after a delay

  typedef struct {
    longint unsigned laddr;
    int              domain;
    int              line;
    int              row;
    bit              fill;
    int              mshr;
    bit              err;
    int              due;
  } cache_op_t;

  typedef struct {
    bit              busy;
    bit              err;
    longint unsigned laddr;
    int              waiter_line[$];
    int              waiter_row[$];
  } mshr_t;

  cache_op_t cache_rd_q[$];
  cache_op_t cache_wr_q[$];
  cache_op_t read_exp_q[$];
  mshr_t     mshrs[NUM_MSHRS];
  int        lookup_ready_pct;
  int        answer_delay_max;
  int        row_first_line;
  int        lookups_seen;
  int        fills_seen;
  int        merges_seen;
  int        cache_writes_seen;
  int        cache_wr_stalls;
  int        answers[4];
  int        row_source[ROB_LINES];
  int        mixed_rows;
  int        double_arrivals;
  int        fill_errors_seen;

  // Line sources of a cacheable row (bit 0 cache writes, bit 1 R beats)
  task automatic note_source(input int row, input int source);
    if (row_source[row] != 3 && (row_source[row] | source) == 3) mixed_rows++;
    row_source[row] |= source;
  endtask

  function automatic int find_mshr(input longint unsigned laddr, input bit merge);
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (merge && mshrs[m].busy && !mshrs[m].err && mshrs[m].laddr == laddr &&
          mshrs[m].waiter_line.size() < MSHR_WAITERS - 1) return m;
      if (!merge && !mshrs[m].busy) return m;
    end
    return -1;
  endfunction

  task automatic take_lookup();
    plan_t p;
    cache_op_t op;
    int m;
    if (plan_q.size() == 0) $fatal(1, "lookup without a cacheable row");
    p = plan_q.pop_front();
    if (rob_lookup_laddr != p.laddr[ADDR_W-1:LINE_OFS_W] || rob_lookup_domain != p.domain ||
        rob_lookup_jslot != p.jslot || rob_lookup_slot != p.slot)
      $fatal(1, "lookup mismatch: laddr %h domain %0d jslot %0d slot %0d, expected %h %0d %0d %0d",
             rob_lookup_laddr, rob_lookup_domain, rob_lookup_jslot, rob_lookup_slot,
             p.laddr[ADDR_W-1:LINE_OFS_W], p.domain, p.jslot, p.slot);
    if (p.index == 0) begin
      if (rob_lookup_row != rob_lookup_line) $fatal(1, "first lookup of a row names another row line");
      row_source[rob_lookup_line] = 0;
      row_first_line = rob_lookup_line;
    end else if (rob_lookup_row != row_first_line) begin
      $fatal(1, "lookup %0d of a row names row line %0d, expected %0d", p.index, rob_lookup_row, row_first_line);
    end
    lookups_seen++;
    answers[p.answer]++;
    op.laddr = p.laddr;
    op.domain = p.domain;
    op.line = rob_lookup_line;
    op.row = rob_lookup_row;
    op.fill = 1'b0;
    op.mshr = 0;
    op.err = p.err;
    op.due = cycle + $urandom_range(1, answer_delay_max);
    case (p.answer)
      ANS_HIT, ANS_ERR_WRITE: cache_wr_q.push_back(op);
      ANS_UNCACHED: cache_rd_q.push_back(op);
      default: begin
        // Join a fill of the same line, else allocate, else read uncached
        m = p.err ? -1 : find_mshr(p.laddr, 1'b1);
        if (m >= 0) begin
          mshrs[m].waiter_line.push_back(op.line);
          mshrs[m].waiter_row.push_back(op.row);
          merges_seen++;
        end else begin
          m = find_mshr(p.laddr, 1'b0);
          if (m >= 0) begin
            mshrs[m].busy = 1'b1;
            mshrs[m].err = p.err;
            mshrs[m].laddr = p.laddr;
            mshrs[m].waiter_line.delete();
            mshrs[m].waiter_row.delete();
            op.fill = 1'b1;
            op.mshr = m;
          end
          cache_rd_q.push_back(op);
        end
      end
    endcase
  endtask

  // Oldest due entry, taken out of the queue
  function automatic int due_index(ref cache_op_t q[$]);
    for (int k = 0; k < q.size(); k++) if (q[k].due <= cycle) return k;
    return -1;
  endfunction

  cache_op_t rd_cur;
  cache_op_t wr_cur;

  always @(posedge clk) begin
    if (!rst_n) begin
      cache_lookup_ready <= 1'b0;
      cache_rd_valid     <= 1'b0;
      cache_wr_valid     <= 1'b0;
      cache_rd_domain    <= '0;
      cache_rd_laddr     <= '0;
      cache_rd_line      <= '0;
      cache_rd_row       <= '0;
      cache_rd_fill      <= 1'b0;
      cache_rd_mshr      <= '0;
      cache_wr_line      <= '0;
      cache_wr_row       <= '0;
      cache_wr_err       <= 1'b0;
      cache_wr_data      <= '0;
    end else begin
      if (rob_lookup_valid && cache_lookup_ready) take_lookup();
      cache_lookup_ready <= ($urandom_range(0, 99) < lookup_ready_pct);

      // One-beat reads
      if (cache_rd_valid && rob_cache_rd_ready) begin
        read_exp_q.push_back(rd_cur);
        cache_rd_valid <= 1'b0;
      end
      if (!cache_rd_valid || rob_cache_rd_ready) begin
        int k;
        k = due_index(cache_rd_q);
        if (k >= 0 && $urandom_range(0, 3) != 0) begin
          rd_cur = cache_rd_q[k];
          cache_rd_q.delete(k);
          cache_rd_valid  <= 1'b1;
          cache_rd_domain <= rd_cur.domain[DOMAIN_W-1:0];
          cache_rd_laddr  <= rd_cur.laddr[ADDR_W-1:LINE_OFS_W];
          cache_rd_line   <= rd_cur.line[LINE_ID_W-1:0];
          cache_rd_row    <= rd_cur.row[LINE_ID_W-1:0];
          cache_rd_fill   <= rd_cur.fill;
          cache_rd_mshr   <= rd_cur.mshr[MSHR_W-1:0];
        end
      end

      // Hits, replays and error writes
      if (cache_wr_valid && !rob_cache_wr_ready) cache_wr_stalls++;
      if (cache_wr_valid && rob_cache_wr_ready) begin
        cache_writes_seen++;
        note_source(wr_cur.row, 1);
        cache_wr_valid <= 1'b0;
      end
      if (!cache_wr_valid || rob_cache_wr_ready) begin
        int k;
        k = due_index(cache_wr_q);
        if (k >= 0 && $urandom_range(0, 3) != 0) begin
          wr_cur = cache_wr_q[k];
          cache_wr_q.delete(k);
          cache_wr_valid <= 1'b1;
          cache_wr_line  <= wr_cur.line[LINE_ID_W-1:0];
          cache_wr_row   <= wr_cur.row[LINE_ID_W-1:0];
          cache_wr_err   <= wr_cur.err;
          cache_wr_data  <= wr_cur.err ? {LINE_BITS{1'b1}} : mem_line(wr_cur.laddr);
        end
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
    bit              cache;
    bit              fill;
    int              mshr;
    int              line;
    int              row;
  } tag_t;

  tag_t tags[NUM_TAGS];
  bit   tag_busy[NUM_TAGS];
  int   tag_free_cycle[NUM_TAGS];
  int   cycle;
  int   burst_ready_pct;
  int   beat_pct;
  int   pick_tag;
  int   beat_line;
  int   beat_row;
  int   beat_row_seen;
  bit   write_beat_valid;
  int   write_beat_line;
  bit   beat_fill;
  int   beat_mshr;
  bit   fill_due;
  int   fill_mshr_exp;
  bit   fill_err_exp;
  logic [LINE_BITS-1:0] fill_data_exp;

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
      fill_due = 1'b0;
      beat_row = -1;
      beat_row_seen = -1;
      write_beat_valid = 1'b0;
      write_beat_line = -1;
      for (int t = 0; t < NUM_TAGS; t++) begin
        tag_busy[t] = 1'b0;
        tag_free_cycle[t] = 0;
      end
    end else begin
      // Fill copy, one cycle after its beat
      if (rob_fill_valid !== fill_due) $fatal(1, "fill copy %b, expected %b", rob_fill_valid, fill_due);
      if (fill_due) begin
        int m;
        if (rob_fill_mshr != fill_mshr_exp || rob_fill_err != fill_err_exp ||
            (!fill_err_exp && rob_fill_data != fill_data_exp))
          $fatal(1, "fill copy mismatch: mshr %0d err %b, expected %0d %b", rob_fill_mshr, rob_fill_err,
                 fill_mshr_exp, fill_err_exp);
        m = fill_mshr_exp;
        fills_seen++;
        if (fill_err_exp) fill_errors_seen++;
        // Replays to the merged waiters
        for (int w = 0; w < mshrs[m].waiter_line.size(); w++) begin
          cache_op_t op;
          op.laddr = mshrs[m].laddr;
          op.domain = 0;
          op.line = mshrs[m].waiter_line[w];
          op.row = mshrs[m].waiter_row[w];
          op.fill = 1'b0;
          op.mshr = 0;
          op.err = 1'b0;
          op.due = cycle + $urandom_range(0, 4);
          cache_wr_q.push_back(op);
        end
        mshrs[m].busy = 1'b0;
      end
      fill_due = rdq_rob_valid && beat_fill;
      fill_mshr_exp = beat_mshr;
      fill_err_exp = rdq_r_err;
      fill_data_exp = rdq_r_data;

      // An R beat counts at its row a cycle late, so a cache write to that row
      // in the next cycle takes two arrivals off the row at once
      if (cache_wr_valid && rob_cache_wr_ready && beat_row_seen >= 0 && cache_wr_row == beat_row_seen)
        double_arrivals++;
      beat_row_seen = beat_row;

      // A cache write waits only for an R beat into its bank. The beat is
      // written a cycle after it arrives.
      if (cache_wr_valid) begin
        if (!write_beat_valid && !rob_cache_wr_ready) $fatal(1, "cache write refused without an R beat");
        if (write_beat_valid && write_beat_line >= 0 &&
            rob_cache_wr_ready != (write_beat_line[0] != cache_wr_line[0]))
          $fatal(1, "cache write ready %b with an R beat into line %0d and a write into line %0d",
                 rob_cache_wr_ready, write_beat_line, cache_wr_line);
      end
      write_beat_valid = rdq_rob_valid;
      write_beat_line = beat_line;

      // Burst handshake
      if (rob_burst_valid && rdq_burst_ready) begin
        burst_t e;
        int t;
        t = rdq_burst_tag;
        tag_busy[t] = 1'b1;
        tags[t].sent = 0;
        tags[t].age = 0;
        if (read_exp_q.size() > 0 && rob_burst_beats == 1 &&
            rob_burst_addr == {read_exp_q[0].laddr[ADDR_W-1:LINE_OFS_W], {LINE_OFS_W{1'b0}}} &&
            rob_burst_domain == read_exp_q[0].domain) begin
          cache_op_t op;
          op = read_exp_q.pop_front();
          tags[t].addr = op.laddr;
          tags[t].beats = 1;
          tags[t].err_beat = op.err ? 0 : -1;
          tags[t].cache = 1'b1;
          tags[t].fill = op.fill;
          tags[t].mshr = op.mshr;
          tags[t].line = op.line;
          tags[t].row = op.row;
        end else begin
          if (burst_exp_q.size() == 0) $fatal(1, "unexpected burst at %h", rob_burst_addr);
          e = burst_exp_q.pop_front();
          if (rob_burst_addr != e.addr[ADDR_W-1:0] || rob_burst_beats != e.beats || rob_burst_domain != e.domain)
            $fatal(1, "burst mismatch: got addr %h beats %0d domain %0d, expected %h %0d %0d",
                   rob_burst_addr, rob_burst_beats, rob_burst_domain, e.addr, e.beats, e.domain);
          tags[t].addr = e.addr;
          tags[t].beats = e.beats;
          tags[t].err_beat = e.err_beat;
          tags[t].cache = 1'b0;
          tags[t].fill = 1'b0;
          tags[t].mshr = 0;
          tags[t].line = -1;
          tags[t].row = -1;
        end
      end
      for (int t = 0; t < NUM_TAGS; t++) if (tag_busy[t]) tags[t].age++;

      // Offer the next tag
      pick_tag = find_free_tag();
      rdq_burst_ready <= (pick_tag >= 0) && ($urandom_range(0, 99) < burst_ready_pct);
      rdq_burst_tag   <= (pick_tag >= 0) ? pick_tag[TAG_W-1:0] : '0;

      // One beat of a random busy tag
      rdq_rob_valid <= 1'b0;
      beat_line = -1;
      beat_row = -1;
      beat_fill = 1'b0;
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
            beat_line = tags[t].line;
            beat_row = tags[t].row;
            if (beat_row >= 0) note_source(beat_row, 2);
            beat_fill = tags[t].fill;
            beat_mshr = tags[t].mshr;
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

  // Output room: random per domain, and a bag start only where the domain had room

  int  room_pct;
  bit  room_hold[NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] room_seen;
  int  bags_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_d_room <= '1;
      room_seen = '1;
    end else begin
      if (rob_bag_valid) begin
        bag_t e;
        int d;
        d = rob_bag_domain;
        if (!room_seen[d]) $fatal(1, "bag start of domain %0d released without room", d);
        if (bag_exp_q[d].size() == 0) $fatal(1, "unexpected bag start for domain %0d", d);
        e = bag_exp_q[d].pop_front();
        if (rob_bag_jslot != e.jslot || rob_bag_dim != e.dim)
          $fatal(1, "bag start of domain %0d: jslot %0d dim %0d, expected %0d %0d", d, rob_bag_jslot,
                 rob_bag_dim, e.jslot, e.dim);
        bags_seen++;
      end
      room_seen = wr_d_room;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (room_hold[d]) wr_d_room[d] <= 1'b0;
        else wr_d_room[d] <= ($urandom_range(0, 99) < room_pct);
      end
    end
  end

  // Update row room: random per queue. A row pulse must follow a pick made
  // while its queue had room.

  int  uroom_pct;
  bit  uroom_hold[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] uroom_seen;
  int  uroom_low_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_q_uroom <= '1;
      uroom_seen = '1;
    end else begin
      if (rob_urow_valid) begin
        int q;
        int d;
        int e;
        q = rob_urow_jslot / JOBS_PER_QUEUE;
        d = q % NUM_DOMAINS;
        if (!uroom_seen[q]) $fatal(1, "update row of queue %0d released without row room", q);
        if (urow_exp_q[d].size() == 0) $fatal(1, "unexpected update row pulse for job slot %0d", rob_urow_jslot);
        e = urow_exp_q[d].pop_front();
        if (rob_urow_jslot != e) $fatal(1, "update row pulse for job slot %0d, expected %0d", rob_urow_jslot, e);
        urows_seen++;
      end
      if (rob_ent_free_valid) begin
        if (ent_free_exp[rob_ent_free_idx] == 0) $fatal(1, "unexpected free of update entry %0d", rob_ent_free_idx);
        if (!ent_busy[rob_ent_free_idx]) $fatal(1, "update entry %0d freed while not granted", rob_ent_free_idx);
        ent_free_exp[rob_ent_free_idx]--;
        ent_busy[rob_ent_free_idx] = 1'b0;
        ent_frees_seen++;
      end
      uroom_seen = wr_q_uroom;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (uroom_hold[q]) wr_q_uroom[q] <= 1'b0;
        else wr_q_uroom[q] <= ($urandom_range(0, 99) < uroom_pct);
      end
      if (wr_q_uroom != '1) uroom_low_cycles++;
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
        if (rob_line_sb && rob_line_meta[RM_UPD_BIT]) state_lines_seen++;
        if (rob_line_first && !rob_line_sb) begin
          case (rob_line_meta[RM_KIND_LSB +: KIND_W])
            KIND_GRAD: grads_released++;
            KIND_UPD: begin
              // emp_wr would free the entry at the row's write response
              upds_released++;
              ent_busy[rob_line_meta[RM_ENT_LSB +: ENT_W]] = 1'b0;
            end
            KIND_FAULT: begin
              if (rob_line_meta[RM_UPD_BIT] && rob_line_meta[RM_CODE_LSB +: CODE_W] == CODE_ARRAY_READ)
                upd_faults_seen[0]++;
              if (rob_line_meta[RM_UPD_BIT] && rob_line_meta[RM_CODE_LSB +: CODE_W] == CODE_ROW_READ)
                upd_faults_seen[1]++;
            end
            default: ;
          endcase
        end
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
    if (!rst_n && (rob_row_ready || rob_burst_valid || rob_line_valid || rob_line_free_valid || rob_stop_valid ||
                   rob_lookup_valid || rob_cache_rd_ready || rob_cache_wr_ready || rob_fill_valid || rob_bag_valid ||
                   rob_urow_valid || rob_ent_free_valid))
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
    for (int d = 0; d < NUM_DOMAINS; d++) if (bag_exp_q[d].size() != 0 || urow_exp_q[d].size() != 0) return 1'b0;
    for (int e = 0; e < NUM_ENTS; e++) if (ent_free_exp[e] != 0 || ent_busy[e]) return 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) if (tag_busy[t]) return 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) if (mshrs[m].busy) return 1'b0;
    if (plan_q.size() != 0 || cache_rd_q.size() != 0 || cache_wr_q.size() != 0 || read_exp_q.size() != 0 ||
        cache_rd_valid || cache_wr_valid || rob_lookup_valid) return 1'b0;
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
      bag_exp_q[d].delete();
      urow_exp_q[d].delete();
      lines_held[d] = 0;
    end
    for (int e = 0; e < NUM_ENTS; e++) begin
      ent_free_exp[e] = 0;
      ent_busy[e] = 1'b0;
    end
    plan_q.delete();
    cache_rd_q.delete();
    cache_wr_q.delete();
    read_exp_q.delete();
    for (int m = 0; m < NUM_MSHRS; m++) begin
      mshrs[m].busy = 1'b0;
      mshrs[m].waiter_line.delete();
      mshrs[m].waiter_row.delete();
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
  bit job_upd[NUM_QUEUES];
  bit job_state[NUM_QUEUES];
  int job_fmt[NUM_QUEUES];
  int job_dim[NUM_QUEUES];
  int cache_pct;
  int upd_pct;

  // The queue's next job: a gather, or an update job of one format and dimension
  task automatic next_job(input int q);
    job_seq[q] = (job_seq[q] + 1) % JOBS_PER_QUEUE;
    job_items_left[q] = $urandom_range(1, 30);
    job_upd[q] = ($urandom_range(0, 99) < upd_pct);
    job_state[q] = $urandom_range(0, 1);
    job_fmt[q] = $urandom_range(0, 2);
    job_dim[q] = 8 * $urandom_range(1, (job_fmt[q] == FMT_FP32 || $urandom_range(0, 3) == 0) ? 64 : 20);
  endtask

  // One item of an update job: gradients, rows, skipped indices and faults
  task automatic random_upd_item(input int q, input int err_pct, input int fault_pct);
    int d;
    int js;
    int r;
    d = q % NUM_DOMAINS;
    js = jslot_of(q, job_seq[q]);
    r = $urandom_range(0, 99);
    if (r < fault_pct) begin
      add_upd_marker(d, js, KIND_FAULT, job_state[q]);
    end else if (r < fault_pct + 5) begin
      add_upd_marker(d, js, KIND_ZERO, job_state[q]);
    end else if (r < fault_pct + 20) begin
      add_grad(d, js, job_dim[q], random_row_addr(), ($urandom_range(0, 99) < err_pct) ? $urandom_range(0, 32) : -1);
    end else begin
      add_upd(d, js, job_fmt[q], job_dim[q], job_state[q], random_row_addr(),
              ($urandom_range(0, 99) < err_pct) ? $urandom_range(0, 32) : -1);
    end
  endtask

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
      if (job_upd[q]) add_upd_marker(d, js, KIND_END, job_state[q]);
      else add_marker(d, js, KIND_END);
      next_job(q);
      return;
    end
    job_items_left[q]--;
    if (job_upd[q]) begin
      random_upd_item(q, err_pct, fault_pct);
      return;
    end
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
      if ($urandom_range(0, 99) < cache_pct)
        add_cached_row(d, js, fmt, dim, random_cached_addr());
      else
        add_row(d, js, fmt, dim, random_row_addr(),
                ($urandom_range(0, 99) < err_pct) ? $urandom_range(0, 32) : -1);
    end
  endtask

  task automatic close_jobs();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (job_upd[q]) add_upd_marker(q % NUM_DOMAINS, jslot_of(q, job_seq[q]), KIND_END, job_state[q]);
      else add_marker(q % NUM_DOMAINS, jslot_of(q, job_seq[q]), KIND_END);
      next_job(q);
    end
  endtask

  task automatic set_rates(input int grant_hold, input int burst_ready, input int beat, input int line_ready);
    grant_hold_pct = grant_hold;
    burst_ready_pct = burst_ready;
    beat_pct = beat;
    line_ready_pct = line_ready;
  endtask

  // Share of cacheable rows, lookup ready rate, answer delay and answer mix
  task automatic set_cache(input int cached, input int lookup_ready, input int delay_max, input int hit,
                           input int uncached, input int fill, input int err_write, input int err);
    cache_pct = cached;
    lookup_ready_pct = lookup_ready;
    answer_delay_max = delay_max;
    answer_pct[ANS_HIT] = hit;
    answer_pct[ANS_UNCACHED] = uncached;
    answer_pct[ANS_FILL] = fill;
    answer_pct[ANS_ERR_WRITE] = err_write;
    cache_err_pct = err;
  endtask

  initial begin
    longint unsigned base;
    int first_log;
    int rr_seen[$];
    int frees_before;

    void'($urandom(32'h5EED_0A0B));
    cycle = 0;
    lines_total = 0;
    next_ent = 0;
    upd_pct = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      job_seq[q] = JOBS_PER_QUEUE - 1;
      next_job(q);
    end
    set_rates(0, 100, 100, 100);
    set_cache(0, 100, 20, 25, 25, 40, 10, 3);
    room_pct = 100;
    uroom_pct = 100;
    for (int d = 0; d < NUM_DOMAINS; d++) room_hold[d] = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) uroom_hold[q] = 1'b0;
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

    // Directed: round robin between ready domains while the sink is stalled. Domains 1
    // to 4 get their room only once all their items wait, so domain 0 fills the queues.
    set_rates(0, 100, 100, 0);
    for (int d = 1; d <= 4; d++) room_hold[d] = 1'b1;
    for (int k = 0; k < 12; k++) add_marker(0, jslot_of(0, 1), KIND_EMPTY);
    for (int d = 4; d >= 1; d--) begin
      for (int k = 0; k < 3; k++) add_marker(d, jslot_of(d, 1), KIND_EMPTY);
    end
    while (grant_q.size() != 0 || sched_row_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    first_log = release_log.size();
    for (int d = 1; d <= 4; d++) room_hold[d] = 1'b0;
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

    // Directed: an Adagrad update job. Each UPD's state line leaves first, also
    // where the state word opens a line of its own or the row crosses 4 KB.
    base = 64'h0000_2345_6000;
    first_log = bags_seen;
    add_grad(4, jslot_of(4, 0), 64, base + 64 * 3 + 8, -1);
    add_upd(4, jslot_of(4, 0), FMT_FP32, 64, 1'b1, base + 64 * 50 + 16, -1);
    add_upd(4, jslot_of(4, 0), FMT_FP32, 16, 1'b1, base + 64 * 60, -1);
    add_upd(4, jslot_of(4, 0), FMT_BF16, 24, 1'b1, base + 64 * 70 + 60, -1);
    add_upd(4, jslot_of(4, 0), FMT_FP16, 8, 1'b1, base + 64 * 80 + 48, -1);
    add_upd(4, jslot_of(4, 0), FMT_FP32, 512, 1'b1, base + 64'hFC0 + 4, -1);
    add_upd_marker(4, jslot_of(4, 0), KIND_ZERO, 1'b1);
    add_grad(4, jslot_of(4, 0), 128, base + 64 * 200 + 60, -1);
    add_upd(4, jslot_of(4, 0), FMT_BF16, 128, 1'b0, base + 64 * 90 + 4, -1);
    add_upd_marker(4, jslot_of(4, 0), KIND_END, 1'b1);
    wait_done();
    if (state_lines_seen != 5 || grads_released != 2 || upds_released != 6 || urows_seen != 6)
      $fatal(1, "update job: %0d state lines, %0d gradients, %0d rows, %0d row pulses", state_lines_seen,
             grads_released, upds_released, urows_seen);
    if (bags_seen != first_log) $fatal(1, "an update job started %0d bags", bags_seen - first_log);

    // Directed: queue 4 without row room holds back its UPD and the domain's
    // items behind it, and nothing else. Items of update jobs never wait for
    // bag room, so domain 4's gradient and domain 5's update job go out while
    // both domains have none.
    uroom_hold[4] = 1'b1;
    room_hold[4] = 1'b1;
    room_hold[5] = 1'b1;
    repeat (3) @(posedge clk);
    add_grad(4, jslot_of(4, 1), 32, random_row_addr(), -1);
    add_upd(4, jslot_of(4, 1), FMT_FP32, 32, 1'b0, random_row_addr(), -1);
    add_upd(4, jslot_of(4, 1), FMT_FP32, 32, 1'b0, random_row_addr(), -1);
    add_upd_marker(4, jslot_of(4, 1), KIND_END, 1'b0);
    add_grad(5, jslot_of(13, 0), 16, random_row_addr(), -1);
    add_upd(5, jslot_of(13, 0), FMT_BF16, 64, 1'b1, random_row_addr(), -1);
    add_upd_marker(5, jslot_of(13, 0), KIND_END, 1'b1);
    for (int k = 0; k < 5; k++) add_row(6, jslot_of(6, 1), FMT_BF16, 64, random_row_addr(), -1);
    add_marker(6, jslot_of(6, 1), KIND_END);
    while (grant_q.size() != 0 || sched_row_valid || line_exp_q[5].size() != 0 || line_exp_q[6].size() != 0)
      @(posedge clk);
    repeat (100) @(posedge clk);
    if (urow_exp_q[4].size() != 2 || line_exp_q[4].size() == 0 ||
        line_exp_q[4][0].meta[RM_KIND_LSB +: KIND_W] != KIND_UPD)
      $fatal(1, "queue 4 released an update row without row room, or held back its gradient");
    uroom_hold[4] = 1'b0;
    room_hold[4] = 1'b0;
    room_hold[5] = 1'b0;
    wait_done();

    // Directed: a failed gradient read becomes FAULT(ARRAY_READ) and a failed
    // row read FAULT(ROW_READ). Each cancels its job up to END, and every UPD
    // that fails or is dropped frees its entry once. A FAULT from the index
    // stream cancels an update job the same way.
    frees_before = ent_frees_seen;
    add_grad(2, jslot_of(10, 0), 64, base + 64 * 300 + 4, 2);
    add_upd(2, jslot_of(10, 0), FMT_FP32, 64, 1'b1, base + 64 * 320, -1);
    add_upd(2, jslot_of(10, 0), FMT_FP32, 64, 1'b1, base + 64 * 340, -1);
    add_upd_marker(2, jslot_of(10, 0), KIND_ZERO, 1'b1);
    add_upd_marker(2, jslot_of(10, 0), KIND_END, 1'b1);
    add_grad(2, jslot_of(10, 1), 32, base + 64 * 360, -1);
    add_upd(2, jslot_of(10, 1), FMT_BF16, 32, 1'b1, base + 64 * 380 + 8, -1);
    add_upd(2, jslot_of(10, 1), FMT_BF16, 32, 1'b1, base + 64 * 400 + 40, 1);
    add_upd(2, jslot_of(10, 1), FMT_BF16, 32, 1'b1, base + 64 * 420, -1);
    add_upd_marker(2, jslot_of(10, 1), KIND_END, 1'b1);
    add_upd(2, jslot_of(10, 2), FMT_FP16, 64, 1'b0, base + 64 * 440, -1);
    add_upd_marker(2, jslot_of(10, 2), KIND_FAULT, 1'b0);
    add_upd(2, jslot_of(10, 2), FMT_FP16, 64, 1'b0, base + 64 * 460, -1);
    add_grad(2, jslot_of(10, 2), 64, base + 64 * 480, -1);
    add_upd_marker(2, jslot_of(10, 2), KIND_END, 1'b0);
    wait_done();
    if (upd_faults_seen[0] != 1 || upd_faults_seen[1] != 1)
      $fatal(1, "expected one ARRAY_READ and one ROW_READ fault, saw %0d and %0d", upd_faults_seen[0],
             upd_faults_seen[1]);
    if (ent_frees_seen - frees_before != 5)
      $fatal(1, "expected 5 update entries freed, saw %0d", ent_frees_seen - frees_before);

    // Random traffic with backpressure everywhere, a third of the jobs updates
    upd_pct = 30;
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

    // Cacheable rows: hits, uncached reads, fills with merged waiters and error writes
    set_rates(10, 80, 70, 70);
    set_cache(100, 70, 30, 30, 25, 42, 3, 1);
    for (int k = 0; k < 1500; k++) random_item(0, 1);
    close_jobs();
    wait_done();
    for (int a = 0; a < 4; a++) if (answers[a] == 0) $fatal(1, "cache answer %0d never used", a);
    if (merges_seen == 0 || fills_seen == 0) $fatal(1, "no fill with merged waiters (%0d fills, %0d merges)",
                                                    fills_seen, merges_seen);
    if (fill_errors_seen == 0) $fatal(1, "no fill copy carried an error");
    if (mixed_rows == 0) $fatal(1, "no row got lines from both R and the cache");

    // R beats in every cycle while hits wait for their bank
    set_rates(0, 100, 100, 100);
    set_cache(100, 100, 2, 50, 50, 0, 0, 0);
    for (int k = 0; k < 600; k++) random_item(0, 0);
    close_jobs();
    wait_done();
    if (cache_wr_stalls == 0) $fatal(1, "no cache write waited for an R beat in its bank");
    if (double_arrivals == 0) $fatal(1, "no row lost two arrivals in one cycle");

    // Domain 0 without output room holds back only its own items
    set_cache(40, 100, 10, 30, 25, 42, 3, 0);
    room_hold[0] = 1'b1;
    repeat (3) @(posedge clk);
    for (int k = 0; k < 20; k++) begin
      add_row(0, jslot_of(0, 2), FMT_BF16, 128, random_row_addr(), -1);
      add_cached_row(1, jslot_of(1, 2), FMT_BF16, 128, random_cached_addr());
      add_marker(0, jslot_of(0, 2), KIND_EMPTY);
      add_row(1, jslot_of(1, 2), FMT_FP32, 64, random_row_addr(), -1);
    end
    first_log = line_exp_q[0].size();
    while (line_exp_q[1].size() != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    if (line_exp_q[0].size() != first_log) $fatal(1, "domain 0 released lines without output room");
    room_hold[0] = 1'b0;
    add_marker(0, jslot_of(0, 2), KIND_END);
    add_marker(1, jslot_of(1, 2), KIND_END);
    wait_done();

    // Everything at once: cache traffic, room toggling per domain and backpressure
    set_rates(20, 70, 80, 60);
    set_cache(30, 70, 30, 30, 25, 42, 3, 1);
    room_pct = 60;
    uroom_pct = 60;
    for (int k = 0; k < NUM_RANDOM_ITEMS; k++) random_item(4, 2);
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
    $display("%0d lookups (%0d hits, %0d uncached, %0d fill or merge, %0d error writes), %0d fills, %0d merges",
             lookups_seen, answers[ANS_HIT], answers[ANS_UNCACHED], answers[ANS_FILL], answers[ANS_ERR_WRITE],
             fills_seen, merges_seen);
    $display("%0d cache writes, %0d cycles a cache write waited for its bank, %0d bag starts",
             cache_writes_seen, cache_wr_stalls, bags_seen);
    $display("%0d rows from both R and the cache, %0d double arrivals, %0d fill copies with an error",
             mixed_rows, double_arrivals, fill_errors_seen);
    $display("%0d gradients, %0d update rows (%0d state lines), %0d ARRAY_READ and %0d ROW_READ update faults",
             grads_released, upds_released, state_lines_seen, upd_faults_seen[0], upd_faults_seen[1]);
    $display("%0d update entries freed, %0d cycles with a queue out of row room", ent_frees_seen, uroom_low_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
