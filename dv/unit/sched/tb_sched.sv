// Read scheduler between models of the index heads, the read queue and the
// reorder buffer, with tags and lines returned after random latencies and
// update table entries freed on both ports.
module tb_sched;

`include "emp_defs.vh"

  localparam int WATCHDOG = 1200000;
  localparam int RING = 65536;

  logic                              clk;
  logic                              rst_n;
  logic [NUM_QUEUES*DOMAIN_W-1:0]    regs_q_domain;
  logic [NUM_DOMAINS*WEIGHT_W-1:0]   regs_d_weight;
  logic [NUM_DOMAINS*TAG_CNT_W-1:0]  regs_d_tag_rsv;
  logic [NUM_DOMAINS*TAG_CNT_W-1:0]  regs_d_tag_max;
  logic [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_rsv;
  logic [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_max;
  logic                              dfetch_rd_valid;
  logic                              sched_dfetch_rd_ready;
  logic [QUEUE_W-1:0]                dfetch_rd_queue;
  logic [DOMAIN_W-1:0]               dfetch_rd_domain;
  logic [ADDR_W-1:0]                 dfetch_rd_addr;
  logic [DSLOT_W-1:0]                dfetch_rd_dslot;
  logic [NUM_DOMAINS-1:0]            sched_dfetch_room;
  logic                              idx_rd_valid;
  logic                              sched_idx_rd_ready;
  logic [QUEUE_W-1:0]                idx_rd_queue;
  logic [DOMAIN_W-1:0]               idx_rd_domain;
  logic [ADDR_W-1:0]                 idx_rd_addr;
  logic [CTL_BEATS_W-1:0]            idx_rd_beats;
  logic [STAGE_ID_W-1:0]             idx_rd_sline;
  logic [NUM_DOMAINS-1:0]            sched_idx_room;
  logic [NUM_QUEUES-1:0]             idx_row_valid;
  logic [NUM_QUEUES*RM_W-1:0]        idx_row_meta;
  logic [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr;
  logic [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
  logic [NUM_QUEUES-1:0]             sched_row_pop;
  logic                              sched_ctl_valid;
  logic                              rdq_ctl_ready;
  logic [DOMAIN_W-1:0]               sched_ctl_domain;
  logic [ADDR_W-1:0]                 sched_ctl_addr;
  logic [CTL_BEATS_W-1:0]            sched_ctl_beats;
  logic [DEST_W-1:0]                 sched_ctl_dest;
  logic [STAGE_ID_W-1:0]             sched_ctl_dest_id;
  logic                              sched_row_valid;
  logic                              rob_row_ready;
  logic [RM_W-1:0]                   sched_row_meta;
  logic [ADDR_W-1:0]                 sched_row_addr;
  logic [ROW_LINES_W-1:0]            sched_row_split;
  logic                              rdq_tag_free_valid;
  logic [DOMAIN_W-1:0]               rdq_tag_free_domain;
  logic                              cache_tag_free_valid;
  logic [DOMAIN_W-1:0]               cache_tag_free_domain;
  logic                              rob_line_free_valid;
  logic [DOMAIN_W-1:0]               rob_line_free_domain;
  logic [NUM_DOMAINS*ENT_CNT_W-1:0]  regs_d_ent_rsv;
  logic [NUM_DOMAINS*ENT_CNT_W-1:0]  regs_d_ent_max;
  logic                              wr_ent_free_valid;
  logic [ENT_W-1:0]                  wr_ent_free_idx;
  logic                              rob_ent_free_valid;
  logic [ENT_W-1:0]                  rob_ent_free_idx;

  emp_sched dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_q_domain        (regs_q_domain),
      .regs_d_weight        (regs_d_weight),
      .regs_d_tag_rsv       (regs_d_tag_rsv),
      .regs_d_tag_max       (regs_d_tag_max),
      .regs_d_line_rsv      (regs_d_line_rsv),
      .regs_d_line_max      (regs_d_line_max),
      .dfetch_rd_valid      (dfetch_rd_valid),
      .sched_dfetch_rd_ready(sched_dfetch_rd_ready),
      .dfetch_rd_queue      (dfetch_rd_queue),
      .dfetch_rd_domain     (dfetch_rd_domain),
      .dfetch_rd_addr       (dfetch_rd_addr),
      .dfetch_rd_dslot      (dfetch_rd_dslot),
      .sched_dfetch_room    (sched_dfetch_room),
      .idx_rd_valid         (idx_rd_valid),
      .sched_idx_rd_ready   (sched_idx_rd_ready),
      .idx_rd_queue         (idx_rd_queue),
      .idx_rd_domain        (idx_rd_domain),
      .idx_rd_addr          (idx_rd_addr),
      .idx_rd_beats         (idx_rd_beats),
      .idx_rd_sline         (idx_rd_sline),
      .sched_idx_room       (sched_idx_room),
      .idx_row_valid        (idx_row_valid),
      .idx_row_meta         (idx_row_meta),
      .idx_row_addr         (idx_row_addr),
      .idx_row_split        (idx_row_split),
      .sched_row_pop        (sched_row_pop),
      .sched_ctl_valid      (sched_ctl_valid),
      .rdq_ctl_ready        (rdq_ctl_ready),
      .sched_ctl_domain     (sched_ctl_domain),
      .sched_ctl_addr       (sched_ctl_addr),
      .sched_ctl_beats      (sched_ctl_beats),
      .sched_ctl_dest       (sched_ctl_dest),
      .sched_ctl_dest_id    (sched_ctl_dest_id),
      .sched_row_valid      (sched_row_valid),
      .rob_row_ready        (rob_row_ready),
      .sched_row_meta       (sched_row_meta),
      .sched_row_addr       (sched_row_addr),
      .sched_row_split      (sched_row_split),
      .rdq_tag_free_valid   (rdq_tag_free_valid),
      .rdq_tag_free_domain  (rdq_tag_free_domain),
      .cache_tag_free_valid (cache_tag_free_valid),
      .cache_tag_free_domain(cache_tag_free_domain),
      .rob_line_free_valid  (rob_line_free_valid),
      .rob_line_free_domain (rob_line_free_domain),
      .regs_d_ent_rsv       (regs_d_ent_rsv),
      .regs_d_ent_max       (regs_d_ent_max),
      .wr_ent_free_valid    (wr_ent_free_valid),
      .wr_ent_free_idx      (wr_ent_free_idx),
      .rob_ent_free_valid   (rob_ent_free_valid),
      .rob_ent_free_idx     (rob_ent_free_idx)
  );

  // Row stream item
  class Item;
    bit [KIND_W-1:0]      kind;
    bit [QUEUE_W-1:0]     queue;
    bit [JSLOT_W-1:0]     jslot;
    bit [DOMAIN_W-1:0]    domain;
    bit [BAG_W-1:0]       bag;
    bit [LEN_W-1:0]       len;
    bit [1:0]             part;
    bit                   first;
    bit                   last;
    bit [31:0]            weight;
    bit [DIM_W-1:0]       dim;
    bit [FMT_W-1:0]       fmt;
    bit [MODE_W-1:0]      mode;
    bit [ROW_LINES_W-1:0] nlines;
    bit [ROW_LINES_W-1:0] split;
    bit                   cache;
    bit [CODE_W-1:0]      code;
    bit [DETAIL_W-1:0]    detail;
    bit [ADDR_W-1:0]      addr;
    bit                   upd;
    longint               granted;

    function bit [RM_W-1:0] meta();
      bit [RM_W-1:0] m = '0;
      m[RM_KIND_LSB+:KIND_W] = kind;
      m[RM_JSLOT_LSB+:JSLOT_W] = jslot;
      m[RM_DOMAIN_LSB+:DOMAIN_W] = domain;
      m[RM_BAG_LSB+:BAG_W] = bag;
      m[RM_LEN_LSB+:LEN_W] = len;
      m[RM_PART_LSB+:2] = part;
      m[RM_FIRST_BIT] = first;
      m[RM_LAST_BIT] = last;
      m[RM_WEIGHT_LSB+:FP_W] = weight;
      m[RM_DIM_LSB+:DIM_W] = dim;
      m[RM_FMT_LSB+:FMT_W] = fmt;
      m[RM_MODE_LSB+:MODE_W] = mode;
      m[RM_SKIP_LSB+:4] = addr[5:2];
      m[RM_NLINES_LSB+:ROW_LINES_W] = nlines;
      m[RM_CODE_LSB+:CODE_W] = code;
      m[RM_DETAIL_LSB+:DETAIL_W] = detail;
      m[RM_CACHE_BIT] = cache;
      m[RM_SLOT_LSB+:SLOT_W] = SLOT_W'(jslot);
      m[RM_UPD_BIT] = upd;
      return m;
    endfunction

    // GRAD and UPD are read like rows
    function bit reads();
      return kind == KIND_ROW || kind == KIND_GRAD || kind == KIND_UPD;
    endfunction

    function int lines();
      return reads() ? int'(nlines) : 1;
    endfunction

    // A cacheable row looks up each line on a tag of its own
    function int tags();
      if (!reads()) return 0;
      if (cache) return int'(nlines);
      return (split < nlines) ? 2 : 1;
    endfunction

    function int ents();
      return (kind == KIND_UPD) ? 1 : 0;
    endfunction

    // Markers are charged their one reorder line
    function int bytes();
      return lines() * LINE_BYTES;
    endfunction

    function bit continues();
      return (reads() || kind == KIND_ZERO) && !last;
    endfunction
  endclass

  // Control read as offered and as expected at the output
  class Ctl;
    bit                   is_idx;
    bit [QUEUE_W-1:0]     queue;
    bit [DOMAIN_W-1:0]    domain;
    bit [ADDR_W-1:0]      addr;
    int                   beats;
    bit [STAGE_ID_W-1:0]  dest_id;
    longint               since;
    longint               taken;
  endclass

  // Per-queue traffic profile
  bit     q_on[NUM_QUEUES];
  int     q_dom[NUM_QUEUES];
  int     q_nl_min[NUM_QUEUES];
  int     q_nl_max[NUM_QUEUES];
  int     q_len_max[NUM_QUEUES];
  int     q_marker_pct[NUM_QUEUES];
  int     q_bubble_pct[NUM_QUEUES];
  int     q_split_pct[NUM_QUEUES];
  int     q_cache_pct[NUM_QUEUES];
  bit     q_upd[NUM_QUEUES];
  bit     q_script[NUM_QUEUES];
  bit     drain;

  // Update rows: entry quotas, free latency after the row output, the share
  // of frees that come from the reorder buffer, and a pool of row addresses
  // shared by every update queue (empty for random rows)
  int     d_ent_rsv[NUM_DOMAINS];
  int     d_ent_max[NUM_DOMAINS];
  int     d_free_min[NUM_DOMAINS];
  int     d_free_max[NUM_DOMAINS];
  int     rob_free_pct;
  bit [ADDR_W-1:0] row_pool[$];

  // Per-domain configuration and return latency
  int     d_weight[NUM_DOMAINS];
  int     d_tag_rsv[NUM_DOMAINS];
  int     d_tag_max[NUM_DOMAINS];
  int     d_line_rsv[NUM_DOMAINS];
  int     d_line_max[NUM_DOMAINS];
  int     d_lat_min[NUM_DOMAINS];
  int     d_lat_max[NUM_DOMAINS];

  // Phase knobs
  int     ctl_pct;
  int     idx_beats_min;
  int     ctl_dom_mask;
  int     ready_pct;
  int     ctl_wait_max;
  int     ctl_dom_wait[NUM_DOMAINS];
  int     ctl_dom_limit;
  bit     ctl_dom_wait_on[NUM_DOMAINS];
  int     dual_pct;

  // Models
  Item    pending[NUM_QUEUES][$];
  int     job_seq[NUM_QUEUES];
  int     bag_no[NUM_QUEUES];
  bit     shown[NUM_QUEUES];
  Item    row_expect[$];
  Ctl     ctl_expect[$];
  Ctl     dfetch_cur;
  Ctl     idx_cur;
  Ctl     desc_held[NUM_DSLOTS];
  Ctl     idx_held[NUM_DOMAINS][$];
  bit     ctl_was_free;
  longint blocked_cycles;
  bit [DOMAIN_W-1:0] tag_ring[RING][$];
  bit [DOMAIN_W-1:0] line_ring[RING][$];
  bit [DOMAIN_W-1:0] tag_ready[$];
  bit [DOMAIN_W-1:0] line_ready[$];
  int     ent_ring[RING][$];
  int     ent_ready[$];

  // Scoreboard
  longint cycle;
  int     tags_used[NUM_DOMAINS];
  int     lines_used[NUM_DOMAINS];
  int     ents_used[NUM_DOMAINS];
  bit     ent_held[NUM_ENTS];
  int     ent_domain[NUM_ENTS];
  bit [ADDR_W-1:0] ent_addr[NUM_ENTS];
  longint in_table[bit [ADDR_W-3:0]];
  longint freed_at[bit [ADDR_W-3:0]];
  int     open_queue[NUM_DOMAINS];
  longint bytes[NUM_DOMAINS];
  longint grants[NUM_DOMAINS];
  longint last_grant[NUM_DOMAINS];
  longint max_gap[NUM_DOMAINS];
  bit     measure;
  int     reset_left;
  int     reset_req;
  int     n_resets;
  longint total_rows;
  longint total_ctl;
  longint total_markers;
  longint n_claim;
  longint n_dual;
  longint n_dual_same;
  longint n_cache_rows;
  longint cache_rows_of[MAX_ROW_LINES + 1];
  longint room_low[NUM_DOMAINS];
  int     tag_peak[NUM_DOMAINS];
  int     line_peak[NUM_DOMAINS];
  int     ent_peak[NUM_DOMAINS];
  longint n_upd;
  longint n_waited;
  longint n_ent_claim;
  longint n_ent_claim_spare;
  longint n_dual_free;
  longint n_dual_free_domain;
  int     since_reset;
  bit     in_reset;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // One job of a queue: bags of rows, with markers and an occasional fault
  task automatic make_job(int q);
    int bags = rand_range(1, 4);
    bit [JSLOT_W-1:0] jslot = {4'(q), 2'(job_seq[q])};
    if (q_upd[q]) begin
      make_upd_job(q);
      return;
    end
    job_seq[q]++;
    for (int b = 0; b < bags; b++) begin
      int len = (int'($urandom % 100) < q_marker_pct[q] / 2) ? 0 : rand_range(1, q_len_max[q]);
      bit fault = int'($urandom % 100) < q_marker_pct[q] / 3;
      int fault_at = rand_range(0, len);
      bag_no[q]++;
      if (len == 0) begin
        Item it = new_item(q, jslot, KIND_EMPTY);
        it.first = 1;
        it.last = 1;
        pending[q].push_back(it);
      end
      for (int p = 0; p < len; p++) begin
        Item it;
        if (fault && p == fault_at) begin
          it = new_item(q, jslot, KIND_FAULT);
          it.code = CODE_INDEX_OOB;
          it.detail = {$urandom, $urandom};
          pending[q].push_back(it);
          break;
        end
        it = new_item(q, jslot, (int'($urandom % 100) < q_marker_pct[q]) ? KIND_ZERO : KIND_ROW);
        it.len = LEN_W'(len);
        it.part = 2'(p);
        it.first = (p < PARTIALS);
        it.last = (p == len - 1);
        pending[q].push_back(it);
      end
      if (fault) break;
    end
    pending[q].push_back(new_item(q, jslot, KIND_END));
  endtask

  // One update job: each bag with indices is its gradient, then one UPD per
  // position (ZERO for a skipped index). Empty bags give no item.
  task automatic make_upd_job(int q);
    int bags = rand_range(1, 4);
    bit [JSLOT_W-1:0] jslot = {4'(q), 2'(job_seq[q])};
    bit fault = 0;
    job_seq[q]++;
    for (int b = 0; b < bags && !fault; b++) begin
      int len = (int'($urandom % 100) < q_marker_pct[q] / 2) ? 0 : rand_range(1, q_len_max[q]);
      int fault_at = rand_range(0, len);
      Item it;
      fault = int'($urandom % 100) < q_marker_pct[q] / 3;
      bag_no[q]++;
      if (len == 0) continue;
      it = new_item(q, jslot, KIND_GRAD);
      pending[q].push_back(it);
      for (int p = 0; p < len; p++) begin
        if (fault && p == fault_at) begin
          it = new_item(q, jslot, KIND_FAULT);
          it.code = CODE_ROW_READ;
          pending[q].push_back(it);
          break;
        end
        it = new_item(q, jslot, (int'($urandom % 100) < q_marker_pct[q]) ? KIND_ZERO : KIND_UPD);
        it.last = (p == len - 1);
        pending[q].push_back(it);
      end
    end
    pending[q].push_back(new_item(q, jslot, KIND_END));
  endtask

  // Rows of a scripted update bag, on one queue
  task automatic push_upd_bag(int q, bit [ADDR_W-1:0] rows[$]);
    bit [JSLOT_W-1:0] jslot = {4'(q), 2'(job_seq[q])};
    Item it = new_item(q, jslot, KIND_GRAD);
    pending[q].push_back(it);
    foreach (rows[p]) begin
      it = new_item(q, jslot, KIND_UPD);
      it.addr = rows[p];
      it.detail = rows[p];
      it.last = (p == rows.size() - 1);
      pending[q].push_back(it);
    end
    pending[q].push_back(new_item(q, jslot, KIND_END));
    job_seq[q]++;
  endtask

  function automatic Item new_item(int q, bit [JSLOT_W-1:0] jslot, bit [KIND_W-1:0] kind);
    Item it = new();
    it.kind = kind;
    it.queue = QUEUE_W'(q);
    it.jslot = jslot;
    it.domain = DOMAIN_W'(q_dom[q]);
    it.bag = BAG_W'(bag_no[q]);
    it.weight = $urandom;
    it.dim = DIM_W'(rand_range(1, 64) * 8);
    it.fmt = FMT_W'($urandom);
    it.mode = MODE_W'($urandom);
    it.addr = {$urandom, $urandom};
    it.addr[1:0] = 0;
    it.upd = q_upd[q];
    if (kind == KIND_UPD && row_pool.size() != 0) it.addr = row_pool[$urandom % row_pool.size()];
    if (kind == KIND_UPD) it.detail = it.addr;
    if (kind == KIND_GRAD) begin
      it.nlines = ROW_LINES_W'(rand_range(1, 4));
      it.split = it.nlines;
    end else if (kind == KIND_ROW || kind == KIND_UPD) begin
      it.nlines = ROW_LINES_W'(rand_range(q_nl_min[q], q_nl_max[q]));
      it.split = it.nlines;
      if (it.nlines > 1 && int'($urandom % 100) < q_split_pct[q])
        it.split = ROW_LINES_W'(rand_range(1, int'(it.nlines) - 1));
      it.cache = (kind == KIND_ROW) && int'($urandom % 100) < q_cache_pct[q];
    end else begin
      it.nlines = 1;
      it.split = 1;
    end
    return it;
  endfunction

  // Control requests of one source that a domain has offered and not yet had
  // granted, as emp_dfetch and emp_idx bound them
  function automatic int ctl_waiting(bit is_idx, int d);
    int n = 0;
    if (is_idx) return idx_held[d].size();
    for (int i = 0; i < NUM_DSLOTS; i++) if (desc_held[i] != null && desc_held[i].domain == d) n++;
    return n;
  endfunction

  // A new request, or null when every masked domain is at its limit or has no
  // room. Room is sampled in the cycle before the offer shows, as a source
  // that registers its offer sees it. A descriptor slot is offered again only
  // after its read was granted.
  function automatic Ctl new_ctl(bit is_idx);
    Ctl c = new();
    int doms[$];
    int slots[$];
    if (in_reset) return null;
    for (int d = 0; d < NUM_DOMAINS; d++)
      if (ctl_dom_mask[d] && ctl_waiting(is_idx, d) < ctl_dom_limit &&
          (is_idx ? sched_idx_room[d] : sched_dfetch_room[d]))
        doms.push_back(d);
    for (int i = 0; i < NUM_DSLOTS; i++) if (desc_held[i] == null) slots.push_back(i);
    if (doms.size() == 0 || (!is_idx && slots.size() == 0)) return null;
    c.is_idx = is_idx;
    c.domain = DOMAIN_W'(doms[$urandom % doms.size()]);
    c.queue = QUEUE_W'($urandom);
    c.addr = {$urandom, $urandom};
    c.addr[LINE_OFS_W-1:0] = 0;
    c.beats = is_idx ? rand_range(idx_beats_min, MAX_CTL_BEATS) : 1;
    c.dest_id = is_idx ? STAGE_ID_W'($urandom) : STAGE_ID_W'(slots[$urandom % slots.size()]);
    c.since = cycle;
    return c;
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic clear_state();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pending[q].delete();
      shown[q] = 0;
    end
    row_expect.delete();
    ctl_expect.delete();
    dfetch_cur = null;
    idx_cur = null;
    for (int i = 0; i < NUM_DSLOTS; i++) desc_held[i] = null;
    for (int d = 0; d < NUM_DOMAINS; d++) idx_held[d].delete();
    ctl_was_free = 0;
    for (int i = 0; i < RING; i++) begin
      tag_ring[i].delete();
      line_ring[i].delete();
    end
    tag_ready.delete();
    line_ready.delete();
    for (int i = 0; i < RING; i++) ent_ring[i].delete();
    ent_ready.delete();
    for (int e = 0; e < NUM_ENTS; e++) ent_held[e] = 0;
    in_table.delete();
    freed_at.delete();
    ent_seen = 0;
    ent_seen2 = 0;
    rdq_seen = 0;
    cache_seen = 0;
    line_seen = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      tags_used[d] = 0;
      lines_used[d] = 0;
      ents_used[d] = 0;
      open_queue[d] = -1;
    end
  endtask

  // Over-grant scoreboard
  task automatic check_use();
    int tag_sum = 0;
    int line_sum = 0;
    int tag_claim = 0;
    int line_claim = 0;
    int ent_sum = 0;
    int ent_claim = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (ents_used[d] > d_ent_max[d]) $fatal(1, "cycle %0d: domain %0d holds %0d entries, max %0d", cycle, d,
                                              ents_used[d], d_ent_max[d]);
      ent_sum += ents_used[d];
      ent_claim += (ents_used[d] > d_ent_rsv[d]) ? ents_used[d] : d_ent_rsv[d];
      if (tags_used[d] > d_tag_max[d]) $fatal(1, "cycle %0d: domain %0d holds %0d tags, max %0d", cycle, d,
                                              tags_used[d], d_tag_max[d]);
      if (lines_used[d] > d_line_max[d]) $fatal(1, "cycle %0d: domain %0d holds %0d lines, max %0d", cycle, d,
                                                lines_used[d], d_line_max[d]);
      tag_sum += tags_used[d];
      line_sum += lines_used[d];
      tag_claim += (tags_used[d] > d_tag_rsv[d]) ? tags_used[d] : d_tag_rsv[d];
      line_claim += (lines_used[d] > d_line_rsv[d]) ? lines_used[d] : d_line_rsv[d];
    end
    if (tag_sum > NUM_TAGS || line_sum > ROB_LINES)
      $fatal(1, "cycle %0d: %0d tags and %0d lines in use", cycle, tag_sum, line_sum);
    if (tag_claim > NUM_TAGS || line_claim > ROB_LINES)
      $fatal(1, "cycle %0d: reservations overrun (tags %0d, lines %0d)", cycle, tag_claim, line_claim);
    if (ent_sum > NUM_ENTS || ent_claim > NUM_ENTS)
      $fatal(1, "cycle %0d: %0d entries in use, %0d with reservations", cycle, ent_sum, ent_claim);
  endtask

  task automatic note_grant(int d, int nbytes);
    if (measure) begin
      bytes[d] += nbytes;
      grants[d]++;
      if (last_grant[d] >= 0 && cycle - last_grant[d] > max_gap[d]) max_gap[d] = cycle - last_grant[d];
      last_grant[d] = cycle;
    end
  endtask

  function automatic int ring_slot(int lat);
    return int'((cycle + longint'(lat)) % RING);
  endfunction

  // Quota counters against the scoreboard. A control read granted in the
  // cycle just ended is charged already but shows at the output only now.
  task automatic check_counts();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int pending = (ctl_was_free && sched_ctl_valid && sched_ctl_domain == d) ? 1 : 0;
      if (int'(dut.u_tag_acct.used[d]) != tags_used[d] + pending)
        $fatal(1, "cycle %0d: domain %0d charged %0d tags, expected %0d", cycle, d, dut.u_tag_acct.used[d],
               tags_used[d] + pending);
      if (int'(dut.u_line_acct.used[d]) != lines_used[d])
        $fatal(1, "cycle %0d: domain %0d charged %0d lines, expected %0d", cycle, d, dut.u_line_acct.used[d],
               lines_used[d]);
      if (int'(dut.u_ent_acct.used[d]) != ents_used[d])
        $fatal(1, "cycle %0d: domain %0d charged %0d entries, expected %0d", cycle, d, dut.u_ent_acct.used[d],
               ents_used[d]);
    end
  endtask

  // Room is withheld only while a domain's FIFO may hold three reads, and
  // never in the first cycle the scheduler can take an offer
  task automatic check_room();
    if (since_reset < 2) return;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!sched_dfetch_room[d] && ctl_waiting(0, d) < 3)
        $fatal(1, "cycle %0d: descriptor room of domain %0d low with %0d reads held", cycle, d, ctl_waiting(0, d));
      if (!sched_idx_room[d] && ctl_waiting(1, d) < 3)
        $fatal(1, "cycle %0d: array room of domain %0d low with %0d reads held", cycle, d, ctl_waiting(1, d));
      if (measure && !(sched_dfetch_room[d] && sched_idx_room[d])) room_low[d]++;
    end
  endtask

  // Grants seen in the selection cycle
  task automatic take_grants();
    since_reset++;
    check_counts();
    check_room();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (sched_row_pop[q]) begin
        Item it;
        int d;
        if (!shown[q] || pending[q].size() == 0) $fatal(1, "cycle %0d: pop of queue %0d without a head", cycle, q);
        it = pending[q].pop_front();
        shown[q] = 0;
        d = it.domain;
        if (open_queue[d] >= 0 && open_queue[d] != q)
          $fatal(1, "cycle %0d: queue %0d granted inside a bag of queue %0d (domain %0d)", cycle, q,
                 open_queue[d], d);
        if (it.continues()) open_queue[d] = q;
        else if (open_queue[d] == q) open_queue[d] = -1;
        tags_used[d] += it.tags();
        lines_used[d] += it.lines();
        ents_used[d] += it.ents();
        if (it.kind == KIND_UPD) begin
          if (in_table.exists(it.addr[ADDR_W-1:2]))
            $fatal(1, "cycle %0d: row %h of queue %0d granted while its update granted at cycle %0d is in flight",
                   cycle, it.addr, q, in_table[it.addr[ADDR_W-1:2]]);
          in_table[it.addr[ADDR_W-1:2]] = cycle;
          if (freed_at.exists(it.addr[ADDR_W-1:2]) && cycle - freed_at[it.addr[ADDR_W-1:2]] < 8) n_waited++;
          it.granted = cycle;
          n_upd++;
          if (measure && ents_used[d] > ent_peak[d]) ent_peak[d] = ents_used[d];
        end
        if (measure && tags_used[d] > tag_peak[d]) tag_peak[d] = tags_used[d];
        if (measure && lines_used[d] > line_peak[d]) line_peak[d] = lines_used[d];
        if (it.kind == KIND_ROW && it.cache) n_cache_rows++;
        if (measure && it.kind == KIND_ROW && it.cache && it.nlines <= MAX_ROW_LINES) cache_rows_of[it.nlines]++;
        row_expect.push_back(it);
        note_grant(d, it.bytes());
        if (it.kind == KIND_ROW) total_rows++;
        else total_markers++;
      end
    end
    // Offers taken into holding
    if (sched_dfetch_rd_ready) begin
      if (dfetch_cur == null) $fatal(1, "cycle %0d: descriptor read taken without a request", cycle);
      if (desc_held[dfetch_cur.dest_id] != null)
        $fatal(1, "cycle %0d: descriptor slot %0d taken twice", cycle, dfetch_cur.dest_id);
      dfetch_cur.taken = cycle;
      desc_held[dfetch_cur.dest_id] = dfetch_cur;
      dfetch_cur = null;
    end
    if (sched_idx_rd_ready) begin
      if (idx_cur == null) $fatal(1, "cycle %0d: array read taken without a request", cycle);
      idx_held[idx_cur.domain].push_back(idx_cur);
      idx_cur = null;
    end

    // Every offer was made for a domain with room, so none may wait
    if (dfetch_cur != null && cycle > dfetch_cur.since)
      $fatal(1, "cycle %0d: descriptor read of domain %0d offered with room and not taken", cycle,
             dfetch_cur.domain);
    if (idx_cur != null && cycle > idx_cur.since)
      $fatal(1, "cycle %0d: array read of domain %0d offered with room and not taken", cycle, idx_cur.domain);

    // A control grant loads the output register, so it shows one cycle later
    if (ctl_was_free && sched_ctl_valid) take_ctl_grant();
    ctl_was_free = !sched_ctl_valid || rdq_ctl_ready;
    check_use();
    if (dut.claim) n_claim++;
    if (dut.ent_claim) n_ent_claim++;
    if (dut.ent_claim && (dut.grant_row_dom & ~dut.turn_onehot) != 0) n_ent_claim_spare++;

    // Cycles in which a domain at its tag maximum has a control read waiting
    for (int d = 0; d < NUM_DOMAINS; d++)
      if (measure && !ctl_dom_wait_on[d] && tags_used[d] >= d_tag_max[d] &&
          ctl_waiting(0, d) + ctl_waiting(1, d) != 0)
        blocked_cycles++;
  endtask

  // The granted control read must be the oldest held one of its domain and source
  task automatic take_ctl_grant();
    Ctl c;
    int wait_cycles;
    if (sched_ctl_dest == DEST_DESC) begin
      c = desc_held[sched_ctl_dest_id[DSLOT_W-1:0]];
      if (c == null || sched_ctl_dest_id >= NUM_DSLOTS)
        $fatal(1, "cycle %0d: descriptor grant for slot %0d, which holds no read", cycle, sched_ctl_dest_id);
      for (int i = 0; i < NUM_DSLOTS; i++)
        if (desc_held[i] != null && desc_held[i].domain == c.domain && desc_held[i].taken < c.taken)
          $fatal(1, "cycle %0d: descriptor slot %0d granted ahead of older slot %0d", cycle, sched_ctl_dest_id, i);
      desc_held[sched_ctl_dest_id[DSLOT_W-1:0]] = null;
    end else begin
      if (idx_held[sched_ctl_domain].size() == 0)
        $fatal(1, "cycle %0d: array grant for domain %0d, which holds no read", cycle, sched_ctl_domain);
      c = idx_held[sched_ctl_domain].pop_front();
    end
    if (sched_ctl_domain != c.domain || sched_ctl_addr != c.addr || sched_ctl_beats != CTL_BEATS_W'(c.beats) ||
        sched_ctl_dest_id != c.dest_id)
      $fatal(1, "cycle %0d: granted control read differs from the held request", cycle);
    tags_used[c.domain]++;
    ctl_expect.push_back(c);
    note_grant(c.domain, c.beats * LINE_BYTES);
    wait_cycles = int'(cycle - 1 - c.since);
    if (ctl_dom_wait_on[c.domain]) begin
      if (wait_cycles > ctl_wait_max) ctl_wait_max = wait_cycles;
      if (wait_cycles > ctl_dom_wait[c.domain]) ctl_dom_wait[c.domain] = wait_cycles;
    end
    total_ctl++;
  endtask

  // Outputs against the granted order, and the resource returns they cause
  task automatic take_outputs();
    if (sched_row_valid && rob_row_ready) begin
      Item it;
      int lat;
      bit [RM_W-1:0] expect_meta;
      if (row_expect.size() == 0) $fatal(1, "cycle %0d: row output without a grant", cycle);
      it = row_expect.pop_front();
      expect_meta = it.meta();
      if (it.kind == KIND_UPD) expect_meta[RM_ENT_LSB+:ENT_W] = sched_row_meta[RM_ENT_LSB+:ENT_W];
      if (sched_row_meta != expect_meta || sched_row_addr != it.addr || sched_row_split != it.split)
        $fatal(1, "cycle %0d: row output differs from the granted head of queue %0d", cycle, it.queue);
      if (it.kind == KIND_UPD) begin
        int ent = int'(sched_row_meta[RM_ENT_LSB+:ENT_W]);
        if (ent_held[ent]) $fatal(1, "cycle %0d: entry %0d handed out twice", cycle, ent);
        ent_held[ent] = 1;
        ent_domain[ent] = it.domain;
        ent_addr[ent] = it.addr;
        ent_ring[ring_slot(rand_range(d_free_min[it.domain], d_free_max[it.domain]))].push_back(ent);
      end
      lat = rand_range(d_lat_min[it.domain], d_lat_max[it.domain]);
      for (int t = 0; t < it.tags(); t++) tag_ring[ring_slot(lat)].push_back(it.domain);
      for (int l = 0; l < it.lines(); l++) line_ring[ring_slot(lat + rand_range(1, 20))].push_back(it.domain);
    end
    if (sched_ctl_valid && rdq_ctl_ready) begin
      Ctl c;
      if (ctl_expect.size() == 0) $fatal(1, "cycle %0d: control output without a grant", cycle);
      c = ctl_expect.pop_front();
      if (sched_ctl_domain != c.domain || sched_ctl_addr != c.addr || sched_ctl_beats != CTL_BEATS_W'(c.beats) ||
          sched_ctl_dest != (c.is_idx ? DEST_STAGE : DEST_DESC) || sched_ctl_dest_id != c.dest_id)
        $fatal(1, "cycle %0d: control output differs from the granted request", cycle);
      tag_ring[ring_slot(rand_range(d_lat_min[c.domain], d_lat_max[c.domain]))].push_back(c.domain);
    end
  endtask

  // Returns that the scheduler saw in the cycle before the one just ended.
  // It registers them and counts them a cycle after they arrive.
  bit                rdq_seen;
  bit                cache_seen;
  bit                line_seen;
  bit [DOMAIN_W-1:0] rdq_seen_domain;
  bit [DOMAIN_W-1:0] cache_seen_domain;
  bit [DOMAIN_W-1:0] line_seen_domain;

  // Entry frees take one cycle more, because the domain is read from the
  // table first
  int                ent_seen;
  int                ent_seen2;
  int                ent_seen_domain[2];
  int                ent_seen2_domain[2];

  task automatic apply_returns();
    bit rdq_go;
    bit cache_go;
    if (rdq_seen) tags_used[rdq_seen_domain]--;
    if (cache_seen) tags_used[cache_seen_domain]--;
    if (line_seen) lines_used[line_seen_domain]--;
    for (int i = 0; i < ent_seen2; i++) ents_used[ent_seen2_domain[i]]--;
    ent_seen2 = ent_seen;
    ent_seen2_domain = ent_seen_domain;
    ent_seen = 0;
    if (wr_ent_free_valid) ent_seen_domain[ent_seen++] = ent_domain[wr_ent_free_idx];
    if (rob_ent_free_valid) ent_seen_domain[ent_seen++] = ent_domain[rob_ent_free_idx];
    rdq_seen = rdq_tag_free_valid;
    cache_seen = cache_tag_free_valid;
    line_seen = rob_line_free_valid;
    rdq_seen_domain = rdq_tag_free_domain;
    cache_seen_domain = cache_tag_free_domain;
    line_seen_domain = rob_line_free_domain;
    if (measure && rdq_tag_free_valid && cache_tag_free_valid) begin
      n_dual++;
      if (rdq_tag_free_domain == cache_tag_free_domain) n_dual_same++;
    end
    while (tag_ring[cycle % RING].size() != 0) tag_ready.push_back(tag_ring[cycle % RING].pop_front());
    while (line_ring[cycle % RING].size() != 0) line_ready.push_back(line_ring[cycle % RING].pop_front());

    // Tags come back on either port, on both in one cycle when two are due
    rdq_go = (tag_ready.size() != 0) && (tag_ready.size() > 1 || int'($urandom % 100) >= dual_pct / 2);
    cache_go = (tag_ready.size() > (rdq_go ? 1 : 0)) && (!rdq_go || int'($urandom % 100) < dual_pct);
    rdq_tag_free_valid <= rdq_go;
    cache_tag_free_valid <= cache_go;
    if (rdq_go) rdq_tag_free_domain <= tag_ready.pop_front();
    else rdq_tag_free_domain <= DOMAIN_W'($urandom);
    if (cache_go) cache_tag_free_domain <= tag_ready.pop_front();
    else cache_tag_free_domain <= DOMAIN_W'($urandom);
    rob_line_free_valid <= (line_ready.size() != 0);
    if (line_ready.size() != 0) rob_line_free_domain <= line_ready.pop_front();
    else rob_line_free_domain <= DOMAIN_W'($urandom);

    // Entries are freed on either port, on both in one cycle when two are due
    while (ent_ring[cycle % RING].size() != 0) ent_ready.push_back(ent_ring[cycle % RING].pop_front());
    begin
      int  picked[2];
      bit  use_port[2];
      use_port[0] = 0;
      use_port[1] = 0;
      if (ent_ready.size() > 1) begin
        use_port[0] = 1;
        use_port[1] = 1;
      end else if (ent_ready.size() == 1) begin
        use_port[int'($urandom % 100) < rob_free_pct] = 1;
      end
      for (int port = 0; port < 2; port++) begin
        if (use_port[port]) begin
          int ent = ent_ready.pop_front();
          picked[port] = ent;
          ent_held[ent] = 0;
          in_table.delete(ent_addr[ent][ADDR_W-1:2]);
          freed_at[ent_addr[ent][ADDR_W-1:2]] = cycle;
        end else begin
          picked[port] = 0;
        end
      end
      if (use_port[0] && use_port[1]) begin
        n_dual_free++;
        if (ent_domain[picked[0]] == ent_domain[picked[1]]) n_dual_free_domain++;
      end
      wr_ent_free_valid <= use_port[0];
      wr_ent_free_idx <= ENT_W'(picked[0]);
      rob_ent_free_valid <= use_port[1];
      rob_ent_free_idx <= ENT_W'(picked[1]);
    end
  endtask

  // Heads, control requests and output backpressure for the next cycle
  task automatic drive_inputs();
    bit [NUM_QUEUES-1:0] valid;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q_on[q] && !q_script[q] && !drain && pending[q].size() < 2) make_job(q);
      // A head may show late, but once shown it stays until it is popped,
      // as emp_idx holds it
      if (!shown[q]) shown[q] = (pending[q].size() != 0) && (int'($urandom % 100) >= q_bubble_pct[q]);
      valid[q] = shown[q];
      if (pending[q].size() != 0) begin
        idx_row_meta[q*RM_W+:RM_W] <= pending[q][0].meta();
        idx_row_addr[q*ADDR_W+:ADDR_W] <= pending[q][0].addr;
        idx_row_split[q*ROW_LINES_W+:ROW_LINES_W] <= pending[q][0].split;
      end else begin
        idx_row_meta[q*RM_W+:RM_W] <= {6{$urandom}};
      end
    end
    idx_row_valid <= valid;

    if (dfetch_cur == null && !drain && ctl_dom_mask != 0 && int'($urandom % 100) < ctl_pct) dfetch_cur = new_ctl(0);
    if (idx_cur == null && !drain && ctl_dom_mask != 0 && int'($urandom % 100) < ctl_pct) idx_cur = new_ctl(1);

    dfetch_rd_valid <= (dfetch_cur != null);
    if (dfetch_cur != null) begin
      dfetch_rd_queue <= dfetch_cur.queue;
      dfetch_rd_domain <= dfetch_cur.domain;
      dfetch_rd_addr <= dfetch_cur.addr;
      dfetch_rd_dslot <= dfetch_cur.dest_id[DSLOT_W-1:0];
    end else begin
      dfetch_rd_domain <= DOMAIN_W'($urandom);
    end
    idx_rd_valid <= (idx_cur != null);
    if (idx_cur != null) begin
      idx_rd_queue <= idx_cur.queue;
      idx_rd_domain <= idx_cur.domain;
      idx_rd_addr <= idx_cur.addr;
      idx_rd_beats <= CTL_BEATS_W'(idx_cur.beats);
      idx_rd_sline <= idx_cur.dest_id;
    end else begin
      idx_rd_domain <= DOMAIN_W'($urandom);
    end
    rdq_ctl_ready <= (int'($urandom % 100) < ready_pct);
    rob_row_ready <= (int'($urandom % 100) < ready_pct);
  endtask

  task automatic drive_config();
    for (int q = 0; q < NUM_QUEUES; q++) regs_q_domain[q*DOMAIN_W+:DOMAIN_W] <= DOMAIN_W'(q_dom[q]);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      regs_d_weight[d*WEIGHT_W+:WEIGHT_W] <= WEIGHT_W'(d_weight[d]);
      regs_d_tag_rsv[d*TAG_CNT_W+:TAG_CNT_W] <= TAG_CNT_W'(d_tag_rsv[d]);
      regs_d_tag_max[d*TAG_CNT_W+:TAG_CNT_W] <= TAG_CNT_W'(d_tag_max[d]);
      regs_d_line_rsv[d*LINE_CNT_W+:LINE_CNT_W] <= LINE_CNT_W'(d_line_rsv[d]);
      regs_d_line_max[d*LINE_CNT_W+:LINE_CNT_W] <= LINE_CNT_W'(d_line_max[d]);
      regs_d_ent_rsv[d*ENT_CNT_W+:ENT_CNT_W] <= ENT_CNT_W'(d_ent_rsv[d]);
      regs_d_ent_max[d*ENT_CNT_W+:ENT_CNT_W] <= ENT_CNT_W'(d_ent_max[d]);
    end
  endtask

  // Main loop
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    in_reset = (reset_req > 0) || (reset_left > 0);
    if (reset_req > 0) begin
      rst_n <= 1'b0;
      reset_left = reset_req;
      reset_req = 0;
      clear_state();
      n_resets++;
      since_reset = 0;
      rdq_tag_free_valid <= 1'b0;
      cache_tag_free_valid <= 1'b0;
      rob_line_free_valid <= 1'b0;
      wr_ent_free_valid <= 1'b0;
      rob_ent_free_valid <= 1'b0;
      drive_config();
      drive_inputs();
    end else if (reset_left > 0) begin
      if (sched_ctl_valid || sched_row_valid || sched_row_pop != 0 || sched_dfetch_rd_ready || sched_idx_rd_ready)
        $fatal(1, "cycle %0d: activity in reset", cycle);
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
      drive_config();
      drive_inputs();
    end else begin
      take_grants();
      take_outputs();
      apply_returns();
      drive_inputs();
    end
  end

  task automatic apply_reset(int cycles);
    reset_req = cycles;
    wait (reset_req == 0 && reset_left == 0);
  endtask

  task automatic start_measure();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      bytes[d] = 0;
      grants[d] = 0;
      last_grant[d] = -1;
      max_gap[d] = 0;
    end
    ctl_wait_max = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) ctl_dom_wait[d] = 0;
    blocked_cycles = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      room_low[d] = 0;
      tag_peak[d] = 0;
      line_peak[d] = 0;
      ent_peak[d] = 0;
    end
    measure = 1;
  endtask

  // Gap since the last grant counts too, so a domain starved to the end fails
  task automatic stop_measure();
    measure = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (last_grant[d] >= 0 && cycle - last_grant[d] > max_gap[d]) max_gap[d] = cycle - last_grant[d];
    end
  endtask

  task automatic default_config();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      q_on[q] = 0;
      q_dom[q] = q % NUM_DOMAINS;
      q_nl_min[q] = 1;
      q_nl_max[q] = 4;
      q_len_max[q] = 8;
      q_marker_pct[q] = 0;
      q_bubble_pct[q] = 0;
      q_split_pct[q] = 0;
      q_cache_pct[q] = 0;
      q_upd[q] = 0;
      q_script[q] = 0;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      d_ent_rsv[d] = 0;
      d_ent_max[d] = NUM_ENTS;
      d_free_min[d] = 150;
      d_free_max[d] = 250;
    end
    rob_free_pct = 30;
    row_pool.delete();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      d_weight[d] = 1;
      d_tag_rsv[d] = 0;
      d_tag_max[d] = NUM_TAGS;
      d_line_rsv[d] = 0;
      d_line_max[d] = ROB_LINES;
      d_lat_min[d] = 150;
      d_lat_max[d] = 250;
    end
    ctl_pct = 0;
    ctl_dom_mask = 0;
    ctl_dom_limit = NUM_DSLOTS;
    idx_beats_min = 1;
    for (int d = 0; d < NUM_DOMAINS; d++) ctl_dom_wait_on[d] = 1;
    ready_pct = 90;
    dual_pct = 30;
    drain = 0;
  endtask

  task automatic set_queue(int q, int d, int nl_min, int nl_max, int len_max);
    q_on[q] = 1;
    q_dom[q] = d;
    q_nl_min[q] = nl_min;
    q_nl_max[q] = nl_max;
    q_len_max[q] = len_max;
  endtask

  // Stop new jobs and wait for every item and request to be granted
  task automatic drain_all(int limit);
    int waited = 0;
    bit busy = 1;
    drain = 1;
    while (busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "drain stuck after %0d cycles", limit);
      busy = (dfetch_cur != null) || (idx_cur != null) || (row_expect.size() != 0) || (ctl_expect.size() != 0);
      for (int i = 0; i < NUM_DSLOTS; i++) if (desc_held[i] != null) busy = 1;
      for (int d = 0; d < NUM_DOMAINS; d++) if (idx_held[d].size() != 0) busy = 1;
      for (int q = 0; q < NUM_QUEUES; q++) if (pending[q].size() != 0) busy = 1;
    end
  endtask

  // Wait until every entry handed out has been freed
  task automatic drain_entries(int limit);
    int waited = 0;
    bit busy = 1;
    while (busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "entries still held after %0d cycles", limit);
      busy = 0;
      for (int e = 0; e < NUM_ENTS; e++) if (ent_held[e]) busy = 1;
    end
  endtask

  function automatic real share(int d, int other);
    return 100.0 * real'(bytes[d]) / real'(bytes[d] + bytes[other]);
  endfunction

  initial begin
    real a_share;
    void'($urandom(32'h5c4e_d001));
    rst_n = 1'b0;
    cycle = 0;
    reset_left = 0;
    reset_req = 0;
    measure = 0;
    idx_row_valid = '0;
    idx_row_meta = '0;
    idx_row_addr = '0;
    idx_row_split = '0;
    dfetch_rd_valid = 0;
    idx_rd_valid = 0;
    rdq_ctl_ready = 0;
    rob_row_ready = 0;
    rdq_tag_free_valid = 0;
    cache_tag_free_valid = 0;
    rob_line_free_valid = 0;
    wr_ent_free_valid = 0;
    rob_ent_free_valid = 0;
    default_config();
    clear_state();
    apply_reset(3);

    // Two saturating domains weighted 3:1, small reservations, full maxima
    default_config();
    d_weight[0] = 3;
    d_weight[1] = 1;
    for (int d = 0; d < 2; d++) begin
      d_tag_rsv[d] = 8;
      d_line_rsv[d] = 16;
    end
    set_queue(0, 0, 2, 8, 32);
    set_queue(1, 0, 2, 8, 32);
    set_queue(2, 1, 2, 8, 32);
    set_queue(3, 1, 2, 8, 32);
    for (int q = 0; q < 4; q++) q_split_pct[q] = 10;
    ctl_pct = 2;
    ctl_dom_mask = 8'b0000_0011;
    apply_reset(3);
    repeat (5000) @(posedge clk);
    start_measure();
    repeat (200000) @(posedge clk);
    stop_measure();
    a_share = share(0, 1);
    $display("fairness 3:1: domain 0 %0.2f%%, domain 1 %0.2f%% of %0d bytes", a_share, 100.0 - a_share,
             bytes[0] + bytes[1]);
    if (a_share < 72.0 || a_share > 78.0) $fatal(1, "weighted share %0.2f%% outside 75 +- 3", a_share);
    if (bytes[0] + bytes[1] < 64 * 150000) $fatal(1, "saturating pair moved only %0d bytes", bytes[0] + bytes[1]);

    // 33-line rows against 4-line rows, small reservations
    default_config();
    d_tag_rsv[2] = 4;
    d_line_rsv[2] = 8;
    d_tag_rsv[3] = 4;
    d_line_rsv[3] = 8;
    set_queue(4, 2, 33, 33, 16);
    set_queue(5, 2, 33, 33, 16);
    set_queue(6, 3, 4, 4, 16);
    set_queue(7, 3, 4, 4, 16);
    apply_reset(2);
    repeat (2000) @(posedge clk);
    start_measure();
    repeat (50000) @(posedge clk);
    stop_measure();
    a_share = share(2, 3);
    $display("33-line against 4-line rows: %0.2f%% / %0.2f%%, gaps %0d / %0d cycles", a_share, 100.0 - a_share,
             max_gap[2], max_gap[3]);
    if (a_share < 40.0 || a_share > 60.0 || max_gap[2] > 2000 || max_gap[3] > 2000)
      $fatal(1, "equal weights with unequal rows are not shared");

    // Domain capped at 33 lines with no reservation against one-line rows
    default_config();
    d_line_max[4] = MAX_ROW_LINES;
    d_tag_max[4] = MAX_ROW_LINES;
    set_queue(8, 4, 33, 33, 8);
    set_queue(9, 5, 1, 1, 32);
    set_queue(10, 5, 1, 1, 32);
    apply_reset(2);
    repeat (2000) @(posedge clk);
    start_measure();
    repeat (50000) @(posedge clk);
    stop_measure();
    $display("33-line cap against one-line rows: %0d / %0d grants, gaps %0d / %0d cycles", grants[4], grants[5],
             max_gap[4], max_gap[5]);
    if (grants[4] < 50 || max_gap[4] > 3000 || max_gap[5] > 1000) $fatal(1, "capped domain starved");

    // A domain at its maximum blocks nobody
    default_config();
    d_line_max[6] = 40;
    d_tag_max[6] = 40;
    d_lat_min[6] = 20000;
    d_lat_max[6] = 30000;
    set_queue(11, 6, 1, 4, 8);
    set_queue(12, 7, 1, 4, 8);
    set_queue(13, 0, 1, 4, 8);
    ctl_pct = 5;
    ctl_dom_mask = 8'b1000_0001;
    apply_reset(2);
    repeat (3000) @(posedge clk);
    start_measure();
    repeat (20000) @(posedge clk);
    stop_measure();
    $display("domain at maximum: grants %0d / %0d / %0d, gaps %0d / %0d, control wait %0d, domain 6 peak %0d lines, %0d tags", grants[6], grants[7],
             grants[0], max_gap[7], max_gap[0], ctl_wait_max, line_peak[6], tags_used[6]);
    if (line_peak[6] < 37 || max_gap[7] > 200 || max_gap[0] > 200 || ctl_wait_max > 200)
      $fatal(1, "a domain at its maximum held up the others");

    // Control reads of a domain at its tag maximum wait without holding up
    // another domain's descriptor and array reads
    default_config();
    d_tag_max[6] = MAX_ROW_LINES;
    d_lat_min[6] = 20000;
    d_lat_max[6] = 30000;
    set_queue(11, 6, 1, 4, 8);
    set_queue(12, 7, 1, 4, 8);
    set_queue(13, 0, 1, 4, 8);
    ctl_pct = 10;
    ctl_dom_mask = 8'b1100_0001;
    ctl_dom_limit = 4;
    idx_beats_min = MAX_CTL_BEATS;
    ctl_dom_wait_on[6] = 0;
    apply_reset(2);
    repeat (3000) @(posedge clk);
    start_measure();
    repeat (20000) @(posedge clk);
    stop_measure();
    $display("control beside a domain at its tag maximum: blocked %0d cycles, room low %0d / %0d / %0d cycles, control wait %0d / %0d",
             blocked_cycles, room_low[6], room_low[7], room_low[0], ctl_dom_wait[7], ctl_dom_wait[0]);
    if (room_low[6] < 15000) $fatal(1, "domain 6 kept its room while held at its tag maximum");
    if (tags_used[6] < MAX_ROW_LINES || blocked_cycles < 15000)
      $fatal(1, "domain 6 was not held at its tag maximum with control reads waiting");
    if (ctl_dom_wait[7] > 100 || ctl_dom_wait[0] > 100 || max_gap[7] > 200 || max_gap[0] > 200)
      $fatal(1, "control reads of a domain at its maximum held up the others");

    // Cacheable rows take a tag per line. Domain 2 runs cacheable rows of 8
    // to 16 lines under a tag maximum of 40 and a long latency, so its tags
    // bind before its lines, while domain 3 keeps its one-tag rows going.
    default_config();
    d_tag_max[2] = 40;
    d_lat_min[2] = 2000;
    d_lat_max[2] = 3000;
    set_queue(4, 2, 8, 16, 16);
    set_queue(5, 2, 8, 16, 16);
    set_queue(6, 3, 8, 16, 16);
    q_cache_pct[4] = 100;
    q_cache_pct[5] = 100;
    ctl_pct = 5;
    ctl_dom_mask = 8'b0000_1100;
    dual_pct = 80;
    apply_reset(2);
    repeat (2000) @(posedge clk);
    start_measure();
    repeat (20000) @(posedge clk);
    stop_measure();
    $display("cacheable rows: domain 2 peak %0d tags, %0d / %0d grants, gap %0d, dual returns %0d (%0d same domain)",
             tag_peak[2], grants[2], grants[3], max_gap[3], n_dual, n_dual_same);
    if (tag_peak[2] < 25 || grants[2] < 20 || max_gap[3] > 200)
      $fatal(1, "cacheable rows were not charged a tag per line beside a free domain");

    // Cacheable rows of 1, 2 and 33 lines, one size per domain. The charge of
    // 1, 2 and 33 tags is compared with the counters every cycle.
    default_config();
    set_queue(4, 1, 1, 1, 8);
    set_queue(5, 2, 2, 2, 8);
    set_queue(6, 3, MAX_ROW_LINES, MAX_ROW_LINES, 8);
    q_cache_pct[4] = 100;
    q_cache_pct[5] = 100;
    q_cache_pct[6] = 100;
    apply_reset(2);
    for (int n = 0; n <= MAX_ROW_LINES; n++) cache_rows_of[n] = 0;
    start_measure();
    repeat (5000) @(posedge clk);
    stop_measure();
    $display("cacheable rows of 1, 2 and 33 lines: %0d / %0d / %0d granted, tag peaks %0d / %0d / %0d",
             cache_rows_of[1], cache_rows_of[2], cache_rows_of[MAX_ROW_LINES], tag_peak[1], tag_peak[2], tag_peak[3]);
    if (cache_rows_of[1] < 20 || cache_rows_of[2] < 20 || cache_rows_of[MAX_ROW_LINES] < 20 ||
        tag_peak[3] < MAX_ROW_LINES)
      $fatal(1, "cacheable rows of 1, 2 and 33 lines were not all granted and charged");

    // A queue of markers only against rows, weighted 1:3, shares bytes by
    // weight with each marker charged one line
    default_config();
    d_weight[2] = 1;
    d_weight[3] = 3;
    set_queue(4, 2, 1, 1, 16);
    set_queue(5, 3, 4, 4, 16);
    set_queue(6, 3, 4, 4, 16);
    q_marker_pct[4] = 100;
    apply_reset(2);
    repeat (3000) @(posedge clk);
    start_measure();
    repeat (50000) @(posedge clk);
    stop_measure();
    a_share = share(2, 3);
    $display("markers against rows 1:3: %0.2f%% / %0.2f%% of %0d bytes, gaps %0d / %0d cycles", a_share,
             100.0 - a_share, bytes[2] + bytes[3], max_gap[2], max_gap[3]);
    if (a_share < 22.0 || a_share > 28.0 || max_gap[3] > 2000) $fatal(1, "markers are not charged by weight");

    // Control reads against a row stream that could take every grant
    default_config();
    d_weight[0] = 255;
    d_lat_min[0] = 1;
    d_lat_max[0] = 3;
    set_queue(0, 0, 1, 1, 32);
    set_queue(1, 0, 1, 1, 32);
    ready_pct = 100;
    ctl_pct = 10;
    ctl_dom_mask = 8'b0000_0011;
    apply_reset(2);
    repeat (500) @(posedge clk);
    start_measure();
    repeat (10000) @(posedge clk);
    stop_measure();
    $display("control against a free-running row stream: %0d grants, control wait %0d", grants[0] + grants[1],
             ctl_wait_max);
    if (ctl_wait_max > 8 || grants[0] < 5000) $fatal(1, "control reads and rows do not share the grant");

    // Random configurations with markers, faults, bubbles, splits and control
    // reads, reset in mid-traffic, then a full drain
    for (int round = 0; round < 4; round++) begin
      int tag_left = NUM_TAGS - MAX_ROW_LINES;
      int line_left = ROB_LINES - MAX_ROW_LINES;
      default_config();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        d_weight[d] = rand_range(1, 255);
        d_tag_max[d] = rand_range(MAX_ROW_LINES, NUM_TAGS);
        d_line_max[d] = rand_range(MAX_ROW_LINES, ROB_LINES);
        d_tag_rsv[d] = rand_range(0, (tag_left < d_tag_max[d] ? tag_left : d_tag_max[d]) / 3);
        d_line_rsv[d] = rand_range(0, (line_left < d_line_max[d] ? line_left : d_line_max[d]) / 3);
        tag_left -= d_tag_rsv[d];
        line_left -= d_line_rsv[d];
        d_lat_min[d] = rand_range(1, 100);
        d_lat_max[d] = d_lat_min[d] + rand_range(0, 400);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        set_queue(q, rand_range(0, NUM_DOMAINS - 1), 1, rand_range(1, MAX_ROW_LINES), rand_range(1, 12));
        q_nl_min[q] = rand_range(1, q_nl_max[q]);
        q_marker_pct[q] = rand_range(0, 30);
        q_bubble_pct[q] = rand_range(0, 30);
        q_split_pct[q] = rand_range(0, 30);
        q_cache_pct[q] = rand_range(0, 50);
      end
      dual_pct = rand_range(0, 100);
      ctl_pct = rand_range(5, 40);
      ctl_dom_mask = 8'hFF;
      ready_pct = rand_range(30, 100);
      apply_reset(rand_range(1, 4));
      start_measure();
      repeat (15000) @(posedge clk);
      if (round % 2 == 0) begin
        apply_reset(2);
        repeat (5000) @(posedge clk);
      end
      drain_all(60000);
      stop_measure();
      $display("random round %0d: rows %0d, markers %0d, control %0d, claims %0d, control wait %0d", round,
               total_rows, total_markers, total_ctl, n_claim, ctl_wait_max);
      if (ctl_wait_max > 5000) $fatal(1, "control reads starved for %0d cycles", ctl_wait_max);
    end

    // Bag [7, 7] (UR-2). Position 1 becomes the head while position 0 is in
    // the table, and goes out within a few cycles of position 0's free.
    default_config();
    set_queue(0, 0, 2, 2, 8);
    q_upd[0] = 1;
    q_script[0] = 1;
    d_free_min[0] = 300;
    d_free_max[0] = 300;
    apply_reset(2);
    begin
      bit [ADDR_W-1:0] rows[$];
      Item pos0;
      Item pos1;
      longint freed;
      rows.push_back(48'h0000_0040_001C);
      rows.push_back(48'h0000_0040_001C);
      push_upd_bag(0, rows);
      pos0 = pending[0][1];
      pos1 = pending[0][2];
      drain_all(2000);
      freed = freed_at[pos0.addr[ADDR_W-1:2]];
      $display("bag [7, 7]: positions granted at cycles %0d and %0d, position 0 freed at %0d", pos0.granted,
               pos1.granted, freed);
      if (pos1.granted <= freed || pos1.granted > freed + 8 || pos0.granted + 300 > freed)
        $fatal(1, "position 1 of bag [7, 7] was not released by position 0's free");
      drain_entries(1000);
    end

    // One row at the heads of two domains at once, then the same row again
    // in a third domain: one at a time, each after the other's free
    default_config();
    for (int q = 1; q < 4; q++) begin
      set_queue(q, q, 1, 1, 8);
      q_upd[q] = 1;
      q_script[q] = 1;
      d_free_min[q] = 200;
      d_free_max[q] = 200;
    end
    apply_reset(2);
    begin
      bit [ADDR_W-1:0] rows[$];
      Item heads[3];
      longint order[$];
      rows.push_back(48'h0000_0080_0100);
      for (int q = 1; q < 4; q++) begin
        push_upd_bag(q, rows);
        heads[q-1] = pending[q][1];
      end
      drain_all(3000);
      for (int i = 0; i < 3; i++) order.push_back(heads[i].granted);
      order.sort();
      $display("one row in three domains: granted at cycles %0d, %0d and %0d", order[0], order[1], order[2]);
      if (order[1] < order[0] + 200 || order[2] < order[1] + 200 || order[2] > order[0] + 420)
        $fatal(1, "updates of one row from three domains were not serialized by their frees");
      drain_entries(1000);
    end

    // Two update domains weighted 3:1 on one-line rows with small entry
    // reservations, frees a fixed 1,000 cycles after each row (UR-5). The
    // entries bind long before lines, tags or the bus.
    default_config();
    d_weight[0] = 3;
    d_weight[1] = 1;
    for (int q = 0; q < 4; q++) begin
      set_queue(q, q / 2, 1, 1, 32);
      q_upd[q] = 1;
    end
    for (int d = 0; d < 2; d++) begin
      d_ent_rsv[d] = 2;
      d_free_min[d] = 1000;
      d_free_max[d] = 1000;
    end
    apply_reset(2);
    repeat (5000) @(posedge clk);
    n_ent_claim = 0;
    start_measure();
    repeat (200000) @(posedge clk);
    stop_measure();
    a_share = share(0, 1);
    $display("update rows 3:1 on entries: domain 0 %0.2f%%, domain 1 %0.2f%% of %0d bytes, %0d claim cycles",
             a_share, 100.0 - a_share, bytes[0] + bytes[1], n_ent_claim);
    if (a_share < 72.0 || a_share > 78.0) $fatal(1, "weighted share %0.2f%% outside 75 +- 3", a_share);
    if (n_ent_claim < 10000 || ent_peak[0] + ent_peak[1] < NUM_ENTS - 2)
      $fatal(1, "entries did not bind (%0d claim cycles, peaks %0d and %0d)", n_ent_claim, ent_peak[0],
             ent_peak[1]);

    // A turn holder waiting for entries leaves the line and tag pools to a
    // gathering domain with no reservation. Domain 1 reserves entries it does
    // not use, so domain 0 runs short of the pool below its maximum.
    default_config();
    d_ent_rsv[1] = 32;
    set_queue(0, 0, 1, 1, 32);
    set_queue(1, 0, 1, 1, 32);
    q_upd[0] = 1;
    q_upd[1] = 1;
    d_free_min[0] = 1000;
    d_free_max[0] = 1000;
    set_queue(4, 2, 1, 4, 16);
    set_queue(5, 2, 1, 4, 16);
    apply_reset(2);
    repeat (3000) @(posedge clk);
    n_ent_claim = 0;
    n_ent_claim_spare = 0;
    start_measure();
    repeat (50000) @(posedge clk);
    stop_measure();
    $display("gathers beside an entry claim: %0d / %0d grants, %0d claim cycles, %0d of them with a grant to domain 2",
             grants[0], grants[2], n_ent_claim, n_ent_claim_spare);
    if (n_ent_claim < 5000 || n_ent_claim_spare * 10 < n_ent_claim * 3 || grants[0] < 4000)
      $fatal(1, "an entry claim shut a gathering domain out of the line and tag pools");

    // A domain at its entry maximum is skipped and blocks nobody
    default_config();
    set_queue(8, 4, 1, 2, 16);
    q_upd[8] = 1;
    d_ent_max[4] = 4;
    d_free_min[4] = 3000;
    d_free_max[4] = 3000;
    set_queue(9, 5, 1, 4, 8);
    set_queue(10, 6, 1, 2, 16);
    q_upd[10] = 1;
    d_free_min[6] = 100;
    d_free_max[6] = 300;
    apply_reset(2);
    repeat (4000) @(posedge clk);
    start_measure();
    repeat (20000) @(posedge clk);
    stop_measure();
    $display("domain at its entry maximum: peak %0d entries, grants %0d / %0d / %0d, gaps %0d / %0d", ent_peak[4],
             grants[4], grants[5], grants[6], max_gap[5], max_gap[6]);
    if (ent_peak[4] != 4 || max_gap[5] > 200 || max_gap[6] > 200)
      $fatal(1, "a domain at its entry maximum held up the others");

    // Update and gather queues with rows repeated across queues and domains,
    // frees from both ports, reset in mid-traffic, then a full drain
    for (int round = 0; round < 4; round++) begin
      int ent_left = NUM_ENTS - 1;
      default_config();
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        d_weight[d] = rand_range(1, 255);
        d_ent_max[d] = rand_range(1, NUM_ENTS);
        d_ent_rsv[d] = rand_range(0, (ent_left < d_ent_max[d] ? ent_left : d_ent_max[d]) / 3);
        ent_left -= d_ent_rsv[d];
        d_lat_min[d] = rand_range(1, 100);
        d_lat_max[d] = d_lat_min[d] + rand_range(0, 300);
        d_free_min[d] = rand_range(1, 100);
        d_free_max[d] = d_free_min[d] + rand_range(0, 200);
      end
      if (round < 3) for (int i = 0; i < (4 << round); i++) row_pool.push_back({16'h0000, $urandom} & ~48'h3);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        set_queue(q, rand_range(0, NUM_DOMAINS - 1), 1, rand_range(1, 12), rand_range(1, 12));
        q_nl_min[q] = rand_range(1, q_nl_max[q]);
        q_upd[q] = (q % 4) != 3;
        q_marker_pct[q] = rand_range(0, 20);
        q_bubble_pct[q] = rand_range(0, 30);
        q_split_pct[q] = rand_range(0, 30);
      end
      rob_free_pct = rand_range(10, 90);
      ctl_pct = rand_range(5, 20);
      ctl_dom_mask = 8'hFF;
      ready_pct = rand_range(30, 100);
      apply_reset(rand_range(1, 4));
      start_measure();
      repeat (15000) @(posedge clk);
      if (round % 2 == 1) begin
        apply_reset(2);
        repeat (5000) @(posedge clk);
      end
      drain_all(60000);
      drain_entries(2000);
      stop_measure();
      $display("update round %0d: update rows %0d, waited on a free %0d, entry claims %0d, dual frees %0d", round,
               n_upd, n_waited, n_ent_claim, n_dual_free);
    end

    if (n_upd < 15000 || n_waited < 100 || n_ent_claim < 1000 || n_dual_free < 100 || n_dual_free_domain < 20)
      $fatal(1, "update coverage short: rows %0d waited %0d claims %0d dual frees %0d (%0d same domain)", n_upd,
             n_waited, n_ent_claim, n_dual_free, n_dual_free_domain);

    if (total_markers < 1000 || total_ctl < 1000 || n_claim < 100 || n_resets < 8 || n_cache_rows < 1000 ||
        n_dual_same < 100)
      $fatal(1, "coverage short: markers %0d control %0d claims %0d resets %0d cacheable rows %0d same-domain pairs %0d",
             total_markers, total_ctl, n_claim, n_resets, n_cache_rows, n_dual_same);
    $display("TEST PASSED");
    $finish;
  end

endmodule
