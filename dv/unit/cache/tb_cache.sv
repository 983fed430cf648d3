// Unit test of emp_cache, with the testbench in the place of emp_rob, emp_rdq, memory and emp_sched.
module tb_cache;

  `include "emp_defs.vh"

  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int DRAIN_CYCLES = 200000;
  localparam int SWEEP_CYCLES = 40000;
  localparam int PEND_WINDOW = 6;
  localparam int SETTLE_CYCLES = 300;
  // 1,024 sweep cycles plus the request and extent setup
  localparam int SWEEP_BOUND = 1024 + 32;
  localparam int MAX_READS_SEEN = 8;

  // Outcome of one lookup line as seen from outside the cache
  localparam int OUT_NONE = 0;
  localparam int OUT_WRITE = 1;
  localparam int OUT_FILL = 2;
  localparam int OUT_UNCACHED = 3;

  // Table regions (line addresses)
  localparam longint unsigned SHARED_LBASE = 64'h0000_0100_0000 >> 6;
  localparam longint unsigned PRIV_LBASE = 64'h0000_0200_0000 >> 6;
  localparam longint unsigned PRIV_LSTEP = 64'h0000_0010_0000 >> 6;
  localparam longint unsigned INT8_LBASE = 64'h0000_0300_0000 >> 6;
  localparam longint unsigned EDGE_LBASE = 64'h0000_0400_0000 >> 6;
  localparam longint unsigned EDGE_LSTEP = 64'h0000_0000_2000 >> 6;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Reset is asserted as an edge so that the asynchronous reset takes hold at once
  initial #1 rst_n = 1'b0;

  // DUT ports
  logic [NUM_DOMAINS*CACHE_WAYS-1:0] regs_d_way_mask;
  logic                              regs_inval_valid;
  wire                               cache_inval_ready;
  logic [SLOT_ID_W-1:0]              regs_inval_slot;
  logic [LINE_ADDR_W-1:0]            regs_inval_first;
  logic [LINE_ADDR_W-1:0]            regs_inval_last;
  wire                               cache_inval_done;
  logic [NUM_SLOTS-1:0]              regs_s_inval_pending;
  logic                              rob_lookup_valid;
  logic                              cache_lookup_ready;
  logic [DOMAIN_W-1:0]               rob_lookup_domain;
  logic [JSLOT_W-1:0]                rob_lookup_jslot;
  logic [SLOT_W-1:0]                 rob_lookup_slot;
  logic [LINE_ADDR_W-1:0]            rob_lookup_laddr;
  logic [LINE_ID_W-1:0]              rob_lookup_line;
  logic [LINE_ID_W-1:0]              rob_lookup_row;
  logic                              cache_rd_valid;
  logic                              rob_cache_rd_ready;
  logic [DOMAIN_W-1:0]               cache_rd_domain;
  logic [LINE_ADDR_W-1:0]            cache_rd_laddr;
  logic [LINE_ID_W-1:0]              cache_rd_line;
  logic [LINE_ID_W-1:0]              cache_rd_row;
  logic                              cache_rd_fill;
  logic [MSHR_W-1:0]                 cache_rd_mshr;
  logic                              rob_fill_valid;
  logic [MSHR_W-1:0]                 rob_fill_mshr;
  logic                              rob_fill_err;
  logic [LINE_BITS-1:0]              rob_fill_data;
  logic                              cache_wr_valid;
  logic                              rob_cache_wr_ready;
  logic [LINE_ID_W-1:0]              cache_wr_line;
  logic [LINE_ID_W-1:0]              cache_wr_row;
  logic                              cache_wr_err;
  logic [LINE_BITS-1:0]              cache_wr_data;
  logic                              cache_tag_free_valid;
  logic [DOMAIN_W-1:0]               cache_tag_free_domain;

  emp_cache dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_d_way_mask       (regs_d_way_mask),
      .regs_inval_valid      (regs_inval_valid),
      .cache_inval_ready     (cache_inval_ready),
      .regs_inval_slot       (regs_inval_slot),
      .regs_inval_first      (regs_inval_first),
      .regs_inval_last       (regs_inval_last),
      .cache_inval_done      (cache_inval_done),
      .regs_s_inval_pending  (regs_s_inval_pending),
      .rob_lookup_valid      (rob_lookup_valid),
      .cache_lookup_ready    (cache_lookup_ready),
      .rob_lookup_domain     (rob_lookup_domain),
      .rob_lookup_jslot      (rob_lookup_jslot),
      .rob_lookup_slot       (rob_lookup_slot),
      .rob_lookup_laddr      (rob_lookup_laddr),
      .rob_lookup_line       (rob_lookup_line),
      .rob_lookup_row        (rob_lookup_row),
      .cache_rd_valid        (cache_rd_valid),
      .rob_cache_rd_ready    (rob_cache_rd_ready),
      .cache_rd_domain       (cache_rd_domain),
      .cache_rd_laddr        (cache_rd_laddr),
      .cache_rd_line         (cache_rd_line),
      .cache_rd_row          (cache_rd_row),
      .cache_rd_fill         (cache_rd_fill),
      .cache_rd_mshr         (cache_rd_mshr),
      .rob_fill_valid        (rob_fill_valid),
      .rob_fill_mshr         (rob_fill_mshr),
      .rob_fill_err          (rob_fill_err),
      .rob_fill_data         (rob_fill_data),
      .cache_wr_valid        (cache_wr_valid),
      .rob_cache_wr_ready    (rob_cache_wr_ready),
      .cache_wr_line         (cache_wr_line),
      .cache_wr_row          (cache_wr_row),
      .cache_wr_err          (cache_wr_err),
      .cache_wr_data         (cache_wr_data),
      .cache_tag_free_valid  (cache_tag_free_valid),
      .cache_tag_free_domain (cache_tag_free_domain)
  );

  int cycle;
  bit trace;

  // Slot and domain registers

  longint unsigned slot_base[NUM_SLOTS];
  int unsigned     slot_rows[NUM_SLOTS];
  int              slot_stride[NUM_SLOTS];
  int              slot_dim[NUM_SLOTS];
  int              slot_fmt[NUM_SLOTS];
  logic [CACHE_WAYS-1:0] way_mask[NUM_DOMAINS];

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) regs_d_way_mask[d*CACHE_WAYS +: CACHE_WAYS] = way_mask[d];
  end

  function automatic int slot_id(input int domain, input int slot);
    return domain * SLOTS_PER_DOMAIN + slot;
  endfunction

  function automatic longint unsigned extent_lines(input int sid);
    longint unsigned row_bytes;
    longint unsigned bytes;
    case (slot_fmt[sid])
      FMT_FP32: row_bytes = 4 * slot_dim[sid];
      FMT_INT8: row_bytes = slot_dim[sid] + 8;
      default:  row_bytes = 2 * slot_dim[sid];
    endcase
    bytes = longint'(slot_rows[sid] - 1) * slot_stride[sid] + row_bytes;
    return (bytes + LINE_BYTES - 1) / LINE_BYTES;
  endfunction

  function automatic longint unsigned slot_lbase(input int sid);
    return slot_base[sid] >> LINE_OFS_W;
  endfunction

  // Register side of the invalidation interface, as emp_regs shows it at its
  // ports. regs_s_inval is a one-cycle request, driven with the new slot
  // values. A slot is pending from that cycle until the done pulse of an
  // offer that went out after its last request. One slot is offered at a
  // time, after a random delay, with the lines of its extent at the offer:
  // the first line alone for no rows, and every line up to the top for an
  // extent past 2**48.
  logic [NUM_SLOTS-1:0] regs_s_inval;
  logic [NUM_SLOTS-1:0] inval_pend_q;
  logic [NUM_SLOTS-1:0] inval_again_q;
  bit                   offer_busy;
  bit                   offer_taken;
  int                   offer_delay;
  int                   offers_total;
  int                   reoffers_total;

  assign regs_s_inval_pending = inval_pend_q | regs_s_inval;

  function automatic longint unsigned offer_last(input int sid);
    longint unsigned row_bytes;
    longint unsigned end_byte;
    if (slot_rows[sid] == 0) return slot_lbase(sid);
    case (slot_fmt[sid])
      FMT_FP32: row_bytes = 4 * slot_dim[sid];
      FMT_INT8: row_bytes = slot_dim[sid] + 8;
      default:  row_bytes = 2 * slot_dim[sid];
    endcase
    end_byte = slot_base[sid] + longint'(slot_rows[sid] - 1) * slot_stride[sid] + row_bytes;
    if (end_byte > (longint'(1) << ADDR_W)) return (longint'(1) << LINE_ADDR_W) - 1;
    return (end_byte - 1) >> LINE_OFS_W;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_pend_q <= '0;
      inval_again_q <= '0;
      regs_inval_valid <= 1'b0;
      offer_busy = 1'b0;
      offer_taken = 1'b0;
    end else begin
      logic [NUM_SLOTS-1:0] pend;
      logic [NUM_SLOTS-1:0] again;
      pend = inval_pend_q | regs_s_inval;
      again = inval_again_q;
      if (cache_inval_done && !offer_taken) $fatal(1, "invalidation done pulse with no offer taken");
      if (offer_busy && (regs_inval_valid || offer_taken)) again |= regs_s_inval & (1 << regs_inval_slot);
      if (offer_taken && cache_inval_done) begin
        if (again[regs_inval_slot]) reoffers_total++;
        else pend[regs_inval_slot] = 1'b0;
        pend |= regs_s_inval;
        again[regs_inval_slot] = 1'b0;
        offer_busy = 1'b0;
        offer_taken = 1'b0;
      end
      if (regs_inval_valid && cache_inval_ready) begin
        regs_inval_valid <= 1'b0;
        offer_taken = 1'b1;
      end else if (offer_busy && !regs_inval_valid && !offer_taken) begin
        if (offer_delay == 0) begin
          regs_inval_valid <= 1'b1;
          regs_inval_first <= slot_lbase(regs_inval_slot);
          regs_inval_last <= offer_last(regs_inval_slot);
          offers_total++;
        end else begin
          offer_delay--;
        end
      end else if (!offer_busy && pend != '0) begin
        int pick;
        do pick = $urandom_range(NUM_SLOTS - 1); while (!pend[pick]);
        regs_inval_slot <= pick;
        offer_busy = 1'b1;
        offer_delay = ($urandom_range(3) == 0) ? $urandom_range(6) : 0;
      end
      inval_pend_q <= pend;
      inval_again_q <= again;
    end
  end

  // Slot 0 of every domain covers one shared table, slot 1 a table of its own,
  // slot 2 a shared INT8 table of 17 lines and slot 3 a BF16 table with a
  // 72-byte stride whose last row ends one line past its last row start.
  task automatic set_slot(input int sid, input longint unsigned lbase, input int unsigned rows, input int stride,
                          input int dim, input int fmt);
    slot_base[sid] = lbase << LINE_OFS_W;
    slot_rows[sid] = rows;
    slot_stride[sid] = stride;
    slot_dim[sid] = dim;
    slot_fmt[sid] = fmt;
  endtask

  task automatic default_config();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      set_slot(slot_id(d, 0), SHARED_LBASE, 16384, 64, 16, FMT_FP32);
      set_slot(slot_id(d, 1), PRIV_LBASE + d * PRIV_LSTEP, 4096, 64, 16, FMT_FP32);
      set_slot(slot_id(d, 2), INT8_LBASE, 10, 100, 120, FMT_INT8);
      set_slot(slot_id(d, 3), EDGE_LBASE + d * EDGE_LSTEP, 100, 72, 32, FMT_BF16);
      way_mask[d] = 4'hF;
    end
  endtask

  function automatic longint unsigned shared_line(input int set, input int tag);
    return SHARED_LBASE + longint'(tag) * CACHE_SETS + set;
  endfunction

  function automatic longint unsigned private_line(input int domain, input int k);
    return PRIV_LBASE + domain * PRIV_LSTEP + k;
  endfunction

  // Job slot of queue (domain + 8 * pick) and sequence number
  function automatic int jslot_of(input int domain, input int pick, input int seq);
    return (domain + NUM_DOMAINS * pick) * JOBS_PER_QUEUE + seq;
  endfunction

  // Reference memory: every line has a version, bumped when software changes it

  int mem_ver[longint unsigned];

  function automatic int version_of(input longint unsigned laddr);
    return mem_ver.exists(laddr) ? mem_ver[laddr] : 0;
  endfunction

  function automatic logic [LINE_BITS-1:0] line_data(input longint unsigned laddr, input int ver);
    logic [LINE_BITS-1:0] v;
    logic [31:0] x;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      x = laddr[31:0] * 32'h9E37_79B1 ^ laddr[47:32] * 32'h7F4A_7C15 ^ ver * 32'hC2B2_AE35 ^ w * 32'h85EB_CA6B;
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      x = x * 32'h297A_2D39;
      x = x ^ (x >> 15);
      v[w*32 +: 32] = x;
    end
    return v;
  endfunction

  // Lookup lines, indexed by reorder line

  typedef struct {
    bit              busy;
    bit              sent;
    int              seq;
    int              domain;
    int              jslot;
    int              slot;
    longint unsigned laddr;
    int              row;
    int              ver;
    int              issue_cycle;
    bit              read;
    bit              pend_all;
  } look_t;

  typedef struct {
    int              domain;
    int              jslot;
    int              slot;
    longint unsigned laddr;
    int              nlines;
    int              seq;
  } row_t;

  look_t lk[ROB_LINES];
  int    free_lines[$];
  row_t  row_q[$];
  int    next_seq;
  int    lines_busy;

  // Per lookup (by sequence number) for directed checks
  int outcome[int];
  bit out_err[int];
  int out_mshr[int];
  bit looked[int];

  // Counts per domain
  int lookups_d[NUM_DOMAINS];
  int reads_d[NUM_DOMAINS];
  int writes_d[NUM_DOMAINS];
  int tag_free_d[NUM_DOMAINS];
  int hits_total;
  int fills_total;
  int uncached_total;
  int errors_total;
  int events_total;

  function automatic int add_row(input int domain, input int jslot, input int slot, input longint unsigned laddr,
                                 input int nlines);
    row_t r;
    int sid;
    sid = slot_id(domain, slot);
    if (laddr < slot_lbase(sid) || laddr + nlines > slot_lbase(sid) + extent_lines(sid))
      $fatal(1, "tb: row at line %h outside slot %0d", laddr, sid);
    r.domain = domain;
    r.jslot = jslot;
    r.slot = slot;
    r.laddr = laddr;
    r.nlines = nlines;
    r.seq = next_seq;
    next_seq += nlines;
    row_q.push_back(r);
    return r.seq;
  endfunction

  function automatic int look(input int domain, input int jslot, input int slot, input longint unsigned laddr);
    return add_row(domain, jslot, slot, laddr, 1);
  endfunction

  // Rates and memory behaviour

  int  look_pct;
  int  rd_ready_pct;
  int  wr_ready_pct;
  int  beat_pct;
  int  lat_min;
  int  lat_max;
  bit  look_pause;
  bit  wr_stop;
  bit  hold_all;
  bit  hold_laddr[longint unsigned];
  int  err_next[longint unsigned];
  int  err_pct_of[longint unsigned];

  task automatic set_rates(input int look_rate, input int rd_ready, input int wr_ready, input int beat);
    look_pct = look_rate;
    rd_ready_pct = rd_ready;
    wr_ready_pct = wr_ready;
    beat_pct = beat;
  endtask

  // Lookup driver (emp_rob side)

  bit         drv_active;
  row_t       drv_row;
  int         drv_idx;
  int         drv_lines[MAX_ROW_LINES];
  int         recent_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rob_lookup_valid  <= 1'b0;
      rob_lookup_domain <= '0;
      rob_lookup_jslot  <= '0;
      rob_lookup_slot   <= '0;
      rob_lookup_laddr  <= '0;
      rob_lookup_line   <= '0;
      rob_lookup_row    <= '0;
      drv_active = 1'b0;
    end else begin
      if (rob_lookup_valid && cache_lookup_ready) begin
        int line;
        line = rob_lookup_line;
        lk[line].sent = 1'b1;
        lk[line].issue_cycle = cycle;
        lk[line].ver = version_of(lk[line].laddr);
        lk[line].pend_all = regs_s_inval_pending[slot_id(lk[line].domain, lk[line].slot)];
        recent_q.push_back(line);
        if (trace) $display("[%0d] lookup %s", cycle, line_str(line));
        looked[lk[line].seq] = 1'b1;
        outcome[lk[line].seq] = OUT_NONE;
        lookups_d[lk[line].domain]++;
        events_total++;
        drv_idx++;
        if (drv_idx == drv_row.nlines) drv_active = 1'b0;
      end
      if (!rob_lookup_valid || cache_lookup_ready) begin
        rob_lookup_valid <= 1'b0;
        if (!drv_active && !look_pause && row_q.size() > 0 && free_lines.size() >= row_q[0].nlines) begin
          drv_row = row_q.pop_front();
          for (int k = 0; k < drv_row.nlines; k++) begin
            drv_lines[k] = free_lines.pop_front();
            lines_busy++;
          end
          drv_idx = 0;
          drv_active = 1'b1;
        end
        if (drv_active && !look_pause && $urandom_range(0, 99) < look_pct) begin
          int line;
          line = drv_lines[drv_idx];
          lk[line].busy = 1'b1;
          lk[line].sent = 1'b0;
          lk[line].read = 1'b0;
          lk[line].seq = drv_row.seq + drv_idx;
          lk[line].domain = drv_row.domain;
          lk[line].jslot = drv_row.jslot;
          lk[line].slot = drv_row.slot;
          lk[line].laddr = drv_row.laddr + drv_idx;
          lk[line].row = drv_lines[0];
          rob_lookup_valid  <= 1'b1;
          rob_lookup_domain <= drv_row.domain[DOMAIN_W-1:0];
          rob_lookup_jslot  <= drv_row.jslot[JSLOT_W-1:0];
          rob_lookup_slot   <= drv_row.slot[SLOT_W-1:0];
          rob_lookup_laddr  <= lk[line].laddr[LINE_ADDR_W-1:0];
          rob_lookup_line   <= line[LINE_ID_W-1:0];
          rob_lookup_row    <= drv_lines[0];
        end
      end
    end
  end

  // Errored fills: an error write may go only to a waiter of the job that allocated

  typedef struct {
    longint unsigned laddr;
    int              jslot;
    int              alloc_cycle;
    int              fill_cycle;
  } errfill_t;

  errfill_t errfill_q[$];

  function automatic bit error_write_allowed(input int line);
    foreach (errfill_q[i]) begin
      if (errfill_q[i].laddr == lk[line].laddr && errfill_q[i].jslot == lk[line].jslot &&
          lk[line].issue_cycle >= errfill_q[i].alloc_cycle && lk[line].issue_cycle <= errfill_q[i].fill_cycle + 4)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string line_str(input int line);
    return $sformatf("line %0d (lookup %0d, domain %0d, job slot %0d, slot %0d, laddr %h, issued at %0d)", line,
                     lk[line].seq, lk[line].domain, lk[line].jslot, lk[line].slot, lk[line].laddr,
                     lk[line].issue_cycle);
  endfunction

  // One delivery per lookup line, by the testbench's R beat or by a cache write
  task automatic deliver(input int line, input logic [LINE_BITS-1:0] data, input bit err);
    bit found;
    int now_ver;
    if (!err) begin
      found = 1'b0;
      now_ver = version_of(lk[line].laddr);
      for (int v = lk[line].ver; v <= now_ver; v++) begin
        if (data == line_data(lk[line].laddr, v)) found = 1'b1;
      end
      if (!found) begin
        for (int v = 0; v < lk[line].ver; v++) begin
          if (data == line_data(lk[line].laddr, v))
            $fatal(1, "stale data (version %0d, lookup needs %0d or later) for %s", v, lk[line].ver, line_str(line));
        end
        $fatal(1, "wrong data for %s", line_str(line));
      end
    end else begin
      errors_total++;
    end
    out_err[lk[line].seq] = err;
    lk[line].busy = 1'b0;
    lines_busy--;
    free_lines.push_back(line);
  endtask

  // Read port, memory and fill forwarding (emp_rob, emp_rdq and memory)

  typedef struct {
    int                   line;
    longint unsigned      laddr;
    bit                   fill;
    int                   mshr;
    logic [LINE_BITS-1:0] data;
    bit                   err;
    int                   due;
    int                   jslot;
    int                   alloc_cycle;
  } read_t;

  read_t rd_q[$];
  bit    mshr_busy[NUM_MSHRS];
  logic  r_valid;
  logic [LINE_ID_W-1:0] r_line;
  logic  wr_ready_rand;
  bit    fill_next;
  read_t fill_next_rd;
  int    pick[$];

  function automatic bit held(input longint unsigned laddr);
    return hold_all || hold_laddr.exists(laddr);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rob_cache_rd_ready <= 1'b0;
      rob_fill_valid     <= 1'b0;
      rob_fill_mshr      <= '0;
      rob_fill_err       <= 1'b0;
      rob_fill_data      <= '0;
      r_valid            <= 1'b0;
      r_line             <= '0;
      wr_ready_rand      <= 1'b0;
      fill_next = 1'b0;
    end else begin
      // Pending window of recent lookups
      while (recent_q.size() > 0 && (!lk[recent_q[0]].sent || cycle - lk[recent_q[0]].issue_cycle > PEND_WINDOW))
        void'(recent_q.pop_front());
      foreach (recent_q[i]) begin
        int line;
        line = recent_q[i];
        if (lk[line].busy && !lk[line].read)
          lk[line].pend_all &= regs_s_inval_pending[slot_id(lk[line].domain, lk[line].slot)];
      end

      // Fill beat forwarded the cycle after its R beat
      rob_fill_valid <= fill_next;
      if (fill_next) begin
        rob_fill_mshr <= fill_next_rd.mshr[MSHR_W-1:0];
        rob_fill_err  <= fill_next_rd.err;
        rob_fill_data <= fill_next_rd.data;
        mshr_busy[fill_next_rd.mshr] = 1'b0;
        fill_next = 1'b0;
      end

      // Read requests
      if (cache_rd_valid && rob_cache_rd_ready) begin
        int line;
        int d;
        read_t r;
        line = cache_rd_line;
        d = cache_rd_domain;
        events_total++;
        if (!lk[line].busy || !lk[line].sent) $fatal(1, "read into reorder line %0d, which waits for no lookup", line);
        if (lk[line].read) $fatal(1, "second read for %s", line_str(line));
        if (cache_rd_laddr != lk[line].laddr[LINE_ADDR_W-1:0])
          $fatal(1, "read of laddr %h for %s", cache_rd_laddr, line_str(line));
        if (d != lk[line].domain) $fatal(1, "read charged to domain %0d for %s", d, line_str(line));
        if (cache_rd_row != lk[line].row)
          $fatal(1, "read row %0d, expected %0d for %s", cache_rd_row, lk[line].row, line_str(line));
        if (cache_rd_fill) begin
          if (way_mask[d] == 0) $fatal(1, "fill for a domain with an empty way mask: %s", line_str(line));
          if (mshr_busy[cache_rd_mshr]) $fatal(1, "MSHR %0d has two fills in flight", cache_rd_mshr);
          if (lk[line].pend_all) $fatal(1, "fill allocated while the slot's invalidation is pending: %s", line_str(line));
          mshr_busy[cache_rd_mshr] = 1'b1;
          fills_total++;
        end else begin
          uncached_total++;
        end
        if (trace) $display("[%0d] read fill %0b mshr %0d for lookup %0d", cycle, cache_rd_fill, cache_rd_mshr, lk[line].seq);
        lk[line].read = 1'b1;
        outcome[lk[line].seq] = cache_rd_fill ? OUT_FILL : OUT_UNCACHED;
        out_mshr[lk[line].seq] = cache_rd_mshr;
        reads_d[d]++;
        r.line = line;
        r.laddr = lk[line].laddr;
        r.fill = cache_rd_fill;
        r.mshr = cache_rd_mshr;
        r.jslot = lk[line].jslot;
        r.alloc_cycle = lk[line].issue_cycle;
        r.err = 1'b0;
        if (err_next.exists(r.laddr) && err_next[r.laddr] > 0) begin
          r.err = 1'b1;
          err_next[r.laddr]--;
        end else if (err_pct_of.exists(r.laddr)) begin
          r.err = $urandom_range(0, 99) < err_pct_of[r.laddr];
        end
        r.data = r.err ? {16{$urandom}} : line_data(r.laddr, version_of(r.laddr));
        r.due = cycle + $urandom_range(lat_min, lat_max);
        rd_q.push_back(r);
      end
      rob_cache_rd_ready <= $urandom_range(0, 99) < rd_ready_pct;
      wr_ready_rand <= $urandom_range(0, 99) < wr_ready_pct;

      // One R beat per cycle, picked among the first ready reads so memory reorders
      r_valid <= 1'b0;
      if ($urandom_range(0, 99) < beat_pct) begin
        pick.delete();
        foreach (rd_q[i]) begin
          if (rd_q[i].due <= cycle && !held(rd_q[i].laddr)) pick.push_back(i);
          if (pick.size() == MAX_READS_SEEN) break;
        end
        if (pick.size() > 0) begin
          int i;
          read_t r;
          i = pick[$urandom_range(0, pick.size() - 1)];
          r = rd_q[i];
          rd_q.delete(i);
          r_valid <= 1'b1;
          r_line  <= r.line[LINE_ID_W-1:0];
          if (trace) $display("[%0d] R beat err %0b fill %0b mshr %0d for lookup %0d", cycle, r.err, r.fill, r.mshr, lk[r.line].seq);
          if (r.fill) begin
            fill_next = 1'b1;
            fill_next_rd = r;
            if (r.err) errfill_q.push_back('{laddr: r.laddr, jslot: r.jslot, alloc_cycle: r.alloc_cycle,
                                              fill_cycle: cycle + 1});
          end
          deliver(r.line, r.data, r.err);
        end
      end
    end
  end

  // An R beat is written into its bank of the reorder data RAM in the cycle
  // after it arrives, and a cache write to that bank waits for that cycle.
  logic                 r_write_valid;
  logic [LINE_ID_W-1:0] r_write_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_write_valid <= 1'b0;
      r_write_line  <= '0;
    end else begin
      r_write_valid <= r_valid;
      r_write_line  <= r_line;
    end
  end

  assign rob_cache_wr_ready = rst_n && wr_ready_rand && !wr_stop &&
                              !(r_write_valid && r_write_line[0] == cache_wr_line[0]);

  int bank_waits;

  always @(posedge clk) begin
    if (rst_n && cache_wr_valid && r_write_valid && r_write_line[0] == cache_wr_line[0]) bank_waits++;
  end

  // Cache writes, and the tag that each of them returns in the next cycle
  int tag_wait_q[NUM_DOMAINS][$];
  int wr_cycle_of[int];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cache_tag_free_valid) begin
        events_total++;
        tag_free_d[cache_tag_free_domain]++;
        if (tag_wait_q[cache_tag_free_domain].size() == 0)
          $fatal(1, "tag returned for domain %0d, which took no cache write in the cycle before", cache_tag_free_domain);
        void'(tag_wait_q[cache_tag_free_domain].pop_front());
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (tag_wait_q[d].size() != 0)
          $fatal(1, "domain %0d: no tag returned in the cycle after the cache write taken at cycle %0d", d,
                 tag_wait_q[d][0]);
      end
      if (cache_wr_valid && rob_cache_wr_ready) begin
        int line;
        line = cache_wr_line;
        events_total++;
        if (!lk[line].busy || !lk[line].sent) $fatal(1, "cache write into reorder line %0d, which waits for no lookup", line);
        if (lk[line].read) $fatal(1, "cache write into a line that has its own read: %s", line_str(line));
        if (cache_wr_row != lk[line].row)
          $fatal(1, "cache write row %0d, expected %0d for %s", cache_wr_row, lk[line].row, line_str(line));
        if (lk[line].pend_all) $fatal(1, "served from the cache while the slot's invalidation is pending: %s", line_str(line));
        if (cache_wr_err && !error_write_allowed(line))
          $fatal(1, "error written to a waiter that no failed fill of its own job covers: %s", line_str(line));
        if (trace) $display("[%0d] cache write err %0b for lookup %0d", cycle, cache_wr_err, lk[line].seq);
        tag_wait_q[lk[line].domain].push_back(cycle);
        wr_cycle_of[lk[line].seq] = cycle;
        outcome[lk[line].seq] = OUT_WRITE;
        writes_d[lk[line].domain]++;
        if (!cache_wr_err) hits_total++;
        deliver(line, cache_wr_data, cache_wr_err);
      end
    end
  end

  // Nothing moves while in reset
  always @(posedge clk) begin
    if (!rst_n && (cache_lookup_ready || cache_rd_valid || cache_wr_valid || cache_tag_free_valid))
      $fatal(1, "cache offers a handshake in reset");
  end

  // Handshake payloads hold while valid waits
  logic                          rd_wait;
  logic [DOMAIN_W+LINE_ADDR_W+2*LINE_ID_W+1+MSHR_W-1:0] rd_hold;
  logic                          wr_wait;
  logic [2*LINE_ID_W+1+LINE_BITS-1:0] wr_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_wait <= 1'b0;
      wr_wait <= 1'b0;
    end else begin
      if (rd_wait && !cache_rd_valid) $fatal(1, "cache_rd_valid dropped before its handshake");
      if (rd_wait && rd_hold != {cache_rd_domain, cache_rd_laddr, cache_rd_line, cache_rd_row, cache_rd_fill, cache_rd_mshr})
        $fatal(1, "cache_rd payload changed while valid waited");
      if (wr_wait && !cache_wr_valid) $fatal(1, "cache_wr_valid dropped before its handshake");
      if (wr_wait && wr_hold != {cache_wr_line, cache_wr_row, cache_wr_err, cache_wr_data})
        $fatal(1, "cache_wr payload changed while valid waited");
      rd_wait <= cache_rd_valid && !rob_cache_rd_ready;
      rd_hold <= {cache_rd_domain, cache_rd_laddr, cache_rd_line, cache_rd_row, cache_rd_fill, cache_rd_mshr};
      wr_wait <= cache_wr_valid && !rob_cache_wr_ready;
      wr_hold <= {cache_wr_line, cache_wr_row, cache_wr_err, cache_wr_data};
    end
  end

  // Lookups taken and fills forwarded, counted on one clock of their own so
  // that directed cases can line them up
  int tick;
  int taken_tick[int];
  int fill_tick[int];

  always @(posedge clk) begin
    if (rst_n && rob_lookup_valid && cache_lookup_ready) taken_tick[lk[rob_lookup_line].seq] = tick;
    if (rst_n && rob_fill_valid) fill_tick[rob_fill_mshr] = tick;
    tick++;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Drain and reset

  function automatic bit all_done();
    if (row_q.size() != 0 || drv_active || rob_lookup_valid || lines_busy != 0) return 1'b0;
    if (rd_q.size() != 0 || fill_next || rob_fill_valid) return 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) if (tag_free_d[d] != writes_d[d]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic report_outstanding();
    for (int line = 0; line < ROB_LINES; line++) begin
      if (lk[line].busy && lk[line].sent) $display("  outstanding %s, read %0b", line_str(line), lk[line].read);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (lookups_d[d] != 0)
        $display("  domain %0d: %0d lookups, %0d reads, %0d cache writes, %0d tags returned", d, lookups_d[d],
                 reads_d[d], writes_d[d], tag_free_d[d]);
    end
  endtask

  // Every lookup delivered once, tags returned equal cache writes per domain,
  // and every invalidation finished
  task automatic wait_done();
    int start;
    int events;
    start = cycle;
    while (!all_done()) begin
      @(posedge clk);
      if (cycle - start > DRAIN_CYCLES) begin
        report_outstanding();
        $fatal(1, "no drain after %0d cycles", DRAIN_CYCLES);
      end
    end
    start = cycle;
    while (regs_s_inval_pending != 0) begin
      @(posedge clk);
      if (cycle - start > SWEEP_CYCLES) $fatal(1, "invalidation still pending (%h) on an idle cache", regs_s_inval_pending);
    end
    events = events_total;
    repeat (20) @(posedge clk);
    if (!all_done() || events_total != events) $fatal(1, "cache traffic after drain");
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (lookups_d[d] != reads_d[d] + tag_free_d[d])
        $fatal(1, "domain %0d: %0d lookups, %0d reads and %0d tags returned", d, lookups_d[d], reads_d[d], tag_free_d[d]);
    end
  endtask

  task automatic clear_model();
    for (int line = 0; line < ROB_LINES; line++) lk[line] = '{default: 0};
    free_lines.delete();
    for (int line = 0; line < ROB_LINES; line++) free_lines.push_back(line);
    row_q.delete();
    recent_q.delete();
    rd_q.delete();
    errfill_q.delete();
    hold_laddr.delete();
    err_next.delete();
    err_pct_of.delete();
    hold_all = 1'b0;
    look_pause = 1'b0;
    wr_stop = 1'b0;
    lines_busy = 0;
    for (int m = 0; m < NUM_MSHRS; m++) mshr_busy[m] = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      lookups_d[d] = 0;
      reads_d[d] = 0;
      writes_d[d] = 0;
      tag_free_d[d] = 0;
      tag_wait_q[d].delete();
    end
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(negedge clk);
    clear_model();
    if (regs_s_inval_pending != 0) $fatal(1, "invalidation pending in reset");
    rst_n = 1'b1;
  endtask

  // Phase start: a clean cache, default registers, fast memory without back-pressure
  task automatic begin_phase(input string name);
    $display("[%0d] phase %s", cycle, name);
    default_config();
    regs_s_inval = '0;
    set_rates(100, 100, 100, 100);
    lat_min = 2;
    lat_max = 12;
    do_reset(3);
  endtask

  // Directed helpers

  task automatic wait_looked(input int seq);
    int start;
    start = cycle;
    while (!looked.exists(seq)) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "lookup %0d not taken", seq);
    end
  endtask

  task automatic wait_outcome(input int seq, input string what);
    int start;
    wait_looked(seq);
    start = cycle;
    while (outcome[seq] == OUT_NONE) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "%s: lookup %0d got no read or write", what, seq);
    end
  endtask

  function automatic string out_name(input int o);
    case (o)
      OUT_WRITE:    return "cache write";
      OUT_FILL:     return "fill read";
      OUT_UNCACHED: return "uncached read";
      default:      return "nothing yet";
    endcase
  endfunction

  task automatic expect_out(input int seq, input int expected, input string what);
    if (!outcome.exists(seq) || outcome[seq] != expected)
      $fatal(1, "%s: lookup %0d expected %s, saw %s", what, seq, out_name(expected),
             outcome.exists(seq) ? out_name(outcome[seq]) : "no lookup");
  endtask

  task automatic expect_err(input int seq, input bit expected, input string what);
    if (!out_err.exists(seq) || out_err[seq] != expected)
      $fatal(1, "%s: lookup %0d expected error flag %0b", what, seq, expected);
  endtask

  // Look up one line alone in a drained cache and check the outcome
  task automatic look_alone(input int domain, input int slot, input longint unsigned laddr, input int expected,
                            input string what);
    int seq;
    seq = look(domain, jslot_of(domain, 0, 0), slot, laddr);
    wait_done();
    expect_out(seq, expected, what);
  endtask

  task automatic release_line(input longint unsigned laddr);
    hold_laddr.delete(laddr);
  endtask

  // Memory change and invalidation. Lookups pause across the pulse, so a
  // lookup taken later must see the new contents.
  task automatic rewrite(input longint unsigned lines[$], input logic [NUM_SLOTS-1:0] slots, input int rows_sid,
                         input int unsigned rows);
    look_pause = 1'b1;
    @(negedge clk);
    while (rob_lookup_valid) @(negedge clk);
    foreach (lines[i]) mem_ver[lines[i]] = version_of(lines[i]) + 1;
    if (rows_sid >= 0) slot_rows[rows_sid] = rows;
    regs_s_inval = slots;
    @(negedge clk);
    regs_s_inval = '0;
    look_pause = 1'b0;
    @(negedge clk);
    if ((regs_s_inval_pending & slots) != slots)
      $fatal(1, "invalidation of %h not pending two cycles after the request (%h)", slots, regs_s_inval_pending);
  endtask

  function automatic logic [NUM_SLOTS-1:0] all_domains_slot(input int slot);
    logic [NUM_SLOTS-1:0] m;
    m = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) m[slot_id(d, slot)] = 1'b1;
    return m;
  endfunction

  // Random traffic

  // Rows of a few shared sets collide; private, INT8 and edge rows fill in
  task automatic random_rows(input int count, input int max_domain);
    for (int k = 0; k < count; k++) begin
      int d;
      int r;
      int js;
      int n;
      int sid;
      longint unsigned ext;
      d = $urandom_range(0, max_domain);
      js = jslot_of(d, $urandom_range(0, 1), $urandom_range(0, JOBS_PER_QUEUE - 1));
      r = $urandom_range(0, 99);
      if (r < 60) begin
        n = $urandom_range(1, 2);
        void'(add_row(d, js, 0, shared_line($urandom_range(4, 8), $urandom_range(0, 7)), n));
      end else if (r < 80) begin
        n = ($urandom_range(0, 19) == 0) ? $urandom_range(8, MAX_ROW_LINES) : $urandom_range(1, 3);
        void'(add_row(d, js, 1, private_line(d, $urandom_range(0, 40)), n));
      end else if (r < 90) begin
        sid = slot_id(d, 2);
        ext = extent_lines(sid);
        n = $urandom_range(1, 3);
        void'(add_row(d, js, 2, slot_lbase(sid) + $urandom_range(0, int'(ext) - n), n));
      end else begin
        sid = slot_id(d, 3);
        ext = extent_lines(sid);
        n = $urandom_range(1, 2);
        void'(add_row(d, js, 3, slot_lbase(sid) + $urandom_range(0, int'(ext) - n), n));
      end
    end
  endtask

  task automatic random_errors();
    for (int k = 0; k < 4; k++) err_pct_of[shared_line($urandom_range(4, 8), $urandom_range(0, 7))] = 30;
    for (int k = 0; k < 6; k++) err_pct_of[private_line($urandom_range(0, 7), $urandom_range(0, 40))] = 50;
  endtask

  // Phases

  task automatic phase_random();
    begin_phase("random");
    way_mask[6] = 4'b0011;
    way_mask[7] = 4'b0000;
    random_errors();
    set_rates(70, 75, 65, 80);
    lat_min = 1;
    lat_max = 80;
    random_rows(3000, NUM_DOMAINS - 1);
    wait_done();
    set_rates(100, 100, 100, 100);
    lat_min = 1;
    lat_max = 6;
    random_rows(2000, NUM_DOMAINS - 1);
    wait_done();
    // Slow read port and writes: the lookup pipeline has to stall
    set_rates(100, 20, 15, 100);
    lat_min = 10;
    lat_max = 200;
    random_rows(2000, 3);
    wait_done();
  endtask

  // 40 misses to distinct lines while memory holds every fill
  task automatic phase_mshr_full();
    int seq[40];
    int seen[int];
    begin_phase("mshr_full");
    hold_all = 1'b1;
    for (int k = 0; k < 40; k++) seq[k] = look(k % 4, jslot_of(k % 4, 0, 0), 0, shared_line(16 + k, 0));
    for (int k = 0; k < 40; k++) wait_outcome(seq[k], "mshr_full");
    for (int k = 0; k < NUM_MSHRS; k++) begin
      expect_out(seq[k], OUT_FILL, "mshr_full");
      if (seen.exists(out_mshr[seq[k]])) $fatal(1, "mshr_full: MSHR %0d allocated twice", out_mshr[seq[k]]);
      seen[out_mshr[seq[k]]] = 1;
    end
    for (int k = NUM_MSHRS; k < 40; k++) expect_out(seq[k], OUT_UNCACHED, "mshr_full, no MSHR free");
    hold_all = 1'b0;
    wait_done();
    // Installs finish after the last delivery, and a line is a hit only once installed
    repeat (SETTLE_CYCLES) @(posedge clk);
    for (int k = 0; k < 40; k++) seq[k] = look(k % 4, jslot_of(k % 4, 0, 1), 0, shared_line(16 + k, 0));
    wait_done();
    for (int k = 0; k < NUM_MSHRS; k++) expect_out(seq[k], OUT_WRITE, "mshr_full, installed fill hits");
    for (int k = NUM_MSHRS; k < 40; k++) expect_out(seq[k], OUT_FILL, "mshr_full, uncached line was not installed");
  endtask

  // Twelve requests for one line: the allocator, seven waiters, four uncached
  task automatic phase_waiters();
    int seq[12];
    longint unsigned x;
    begin_phase("waiters");
    x = shared_line(60, 0);
    hold_laddr[x] = 1'b1;
    for (int k = 0; k < 12; k++) seq[k] = look(k % 4, jslot_of(k % 4, 0, k / 4), 0, x);
    wait_outcome(seq[0], "waiters");
    for (int k = MSHR_WAITERS; k < 12; k++) wait_outcome(seq[k], "waiters, list full");
    repeat (30) @(posedge clk);
    expect_out(seq[0], OUT_FILL, "waiters");
    for (int k = 1; k < MSHR_WAITERS; k++) expect_out(seq[k], OUT_NONE, "waiters, merged");
    for (int k = MSHR_WAITERS; k < 12; k++) expect_out(seq[k], OUT_UNCACHED, "waiters, list full");
    release_line(x);
    wait_done();
    for (int k = 1; k < MSHR_WAITERS; k++) begin
      expect_out(seq[k], OUT_WRITE, "waiters, replay");
      expect_err(seq[k], 1'b0, "waiters, replay");
    end
    look_alone(5, 0, x, OUT_WRITE, "waiters, line installed");
  endtask

  // A domain with an empty way mask reads uncached and installs nothing
  task automatic phase_mask_empty();
    longint unsigned y;
    int a;
    int b;
    begin_phase("mask_empty");
    way_mask[3] = 4'b0000;
    for (int k = 0; k < 4; k++) look_alone(3, 0, shared_line(70 + k, 0), OUT_UNCACHED, "mask_empty, first");
    for (int k = 0; k < 4; k++) look_alone(3, 0, shared_line(70 + k, 0), OUT_UNCACHED, "mask_empty, again");
    for (int k = 0; k < 4; k++) look_alone(3, 1, private_line(3, k), OUT_UNCACHED, "mask_empty, own slot");
    y = shared_line(70, 0);
    look_alone(2, 0, y, OUT_FILL, "mask_empty, other domain allocates");
    look_alone(3, 0, y, OUT_WRITE, "mask_empty, hit on a line of another domain");
    // A miss under another domain's fill: merged or uncached, never a fill
    y = shared_line(71, 0);
    hold_laddr[y] = 1'b1;
    a = look(2, jslot_of(2, 0, 0), 0, y);
    b = look(3, jslot_of(3, 0, 0), 0, y);
    wait_outcome(a, "mask_empty");
    repeat (20) @(posedge clk);
    release_line(y);
    wait_done();
  endtask

  // Installs stay inside the allocating domain's ways
  task automatic phase_waymask();
    longint unsigned h1;
    longint unsigned h2;
    int s;
    int seq;
    int hot[$];
    begin_phase("waymask");
    way_mask[0] = 4'b0011;
    way_mask[1] = 4'b1100;
    way_mask[2] = 4'b0001;
    way_mask[4] = 4'b1010;
    way_mask[5] = 4'b0010;
    s = 80;
    h1 = shared_line(s, 0);
    h2 = shared_line(s, 1);
    look_alone(0, 0, h1, OUT_FILL, "waymask, hot line");
    look_alone(0, 0, h2, OUT_FILL, "waymask, hot line");
    look_alone(0, 0, h1, OUT_WRITE, "waymask, hot line hits");
    look_alone(0, 0, h2, OUT_WRITE, "waymask, hot line hits");
    for (int t = 10; t < 30; t++) look_alone(1, 0, shared_line(s, t), OUT_FILL, "waymask, streaming domain");
    look_alone(0, 0, h1, OUT_WRITE, "waymask, hot line stays after another domain streamed");
    look_alone(0, 0, h2, OUT_WRITE, "waymask, hot line stays after another domain streamed");
    look_alone(1, 0, shared_line(s, 29), OUT_WRITE, "waymask, streaming domain keeps two ways");
    look_alone(1, 0, shared_line(s, 28), OUT_WRITE, "waymask, streaming domain keeps two ways");
    look_alone(1, 0, shared_line(s, 27), OUT_FILL, "waymask, streaming domain has only two ways");

    // One way: the second line evicts the first
    s = 81;
    look_alone(2, 0, shared_line(s, 0), OUT_FILL, "waymask, one way");
    look_alone(2, 0, shared_line(s, 1), OUT_FILL, "waymask, one way");
    look_alone(2, 0, shared_line(s, 0), OUT_FILL, "waymask, one way holds one line");

    // The lowest invalid allowed way is taken first
    s = 82;
    look_alone(4, 0, shared_line(s, 0), OUT_FILL, "waymask, lowest invalid way");
    look_alone(5, 0, shared_line(s, 1), OUT_FILL, "waymask, lowest invalid way");
    look_alone(4, 0, shared_line(s, 0), OUT_FILL, "waymask, line in way 1 replaced by the way-1 domain");

    // Hot lines keep hitting while another domain streams through the same sets
    set_rates(80, 80, 80, 90);
    lat_min = 2;
    lat_max = 60;
    for (int st = 84; st < 88; st++) begin
      look_alone(0, 0, shared_line(st, 0), OUT_FILL, "waymask, hot set");
      look_alone(0, 0, shared_line(st, 1), OUT_FILL, "waymask, hot set");
    end
    for (int k = 0; k < 400; k++) begin
      if (k % 8 == 0) begin
        seq = look(0, jslot_of(0, 0, 1), 0, shared_line(84 + (k / 8) % 4, (k / 32) % 2));
        hot.push_back(seq);
      end else begin
        void'(look(1, jslot_of(1, 0, 1), 0, shared_line($urandom_range(84, 87), $urandom_range(2, 40))));
      end
    end
    wait_done();
    foreach (hot[i]) expect_out(hot[i], OUT_WRITE, "waymask, hot line under streaming");
  endtask

  // A hit moves its line to the most recently used place of its set, so the
  // next install evicts a line that was installed later but not hit since.
  // Lines 0 to 3 fill the four ways of a set in order, line 0 is then hit and
  // a domain with ways 0 and 1 installs, which must evict line 1 in way 1. The
  // second round makes the hit from a domain whose own mask excludes way 0.
  task automatic phase_lru();
    int s;
    int hitter[2];
    begin_phase("lru");
    way_mask[2] = 4'b0011;
    way_mask[3] = 4'b1100;
    hitter = '{0, 3};
    foreach (hitter[round]) begin
      s = 90 + round;
      for (int t = 0; t < CACHE_WAYS; t++) look_alone(0, 0, shared_line(s, t), OUT_FILL, "lru, filling the set");
      look_alone(hitter[round], 0, shared_line(s, 0), OUT_WRITE, "lru, hit on the oldest line");
      look_alone(2, 0, shared_line(s, 8), OUT_FILL, "lru, install into ways 0 and 1");
      look_alone(1, 0, shared_line(s, 0), OUT_WRITE, "lru, line hit before the install stays");
      look_alone(1, 0, shared_line(s, 8), OUT_WRITE, "lru, new line installed");
      look_alone(1, 0, shared_line(s, 2), OUT_WRITE, "lru, line outside the installing domain's ways stays");
      look_alone(1, 0, shared_line(s, 3), OUT_WRITE, "lru, line outside the installing domain's ways stays");
      look_alone(1, 0, shared_line(s, 1), OUT_FILL, "lru, least recently used line of ways 0 and 1 evicted");
    end
  endtask

  // Counterexample: a lookup reads the tags in the cycle a fill installs A over B
  task automatic phase_hit_fill();
    longint unsigned a_line;
    longint unsigned b_line;
    int a;
    int b[30];
    int fills;
    begin_phase("hit_fill");
    way_mask[0] = 4'b0001;
    for (int k = 0; k < 12; k++) begin
      a_line = shared_line(100 + k, 0);
      b_line = shared_line(100 + k, 1);
      look_alone(0, 0, b_line, OUT_FILL, "hit_fill, B");
      hold_laddr[a_line] = 1'b1;
      a = look(0, jslot_of(0, 0, 1), 0, a_line);
      wait_outcome(a, "hit_fill, A");
      expect_out(a, OUT_FILL, "hit_fill, A");
      for (int i = 0; i < 30; i++) b[i] = look(2, jslot_of(2, 0, i % 4), 0, b_line);
      wait_looked(b[0]);
      repeat (k) @(posedge clk);
      release_line(a_line);
      wait_done();
      expect_out(b[0], OUT_WRITE, "hit_fill, B hits before the install");
      fills = 0;
      for (int i = 0; i < 30; i++) if (outcome[b[i]] == OUT_FILL) fills++;
      if (fills > 1) $fatal(1, "hit_fill: %0d fills for B, the line has one MSHR until it is installed", fills);
      look_alone(2, 0, a_line, OUT_WRITE, "hit_fill, A installed");
      look_alone(2, 0, b_line, OUT_WRITE, "hit_fill, B refetched");
    end
  endtask

  // Counterexample: a lookup merges in the cycle the fill arrives. A lookup
  // reads its tags in the cycle it is taken and decides in the next, so one
  // taken a cycle before the fill decides in the fill's cycle. The line is
  // installed only after its fill, so such a lookup answered by a cache write
  // has merged. Memory latency is fixed here, because a random one lets the
  // fill come after the MSHR list is full and no merge can meet it.
  task automatic phase_merge_install();
    longint unsigned a_line;
    int a;
    int m[20];
    int offset;
    int merged_one_ahead;
    int merged_two_ahead;
    begin_phase("merge_install");
    lat_max = lat_min;
    merged_one_ahead = 0;
    merged_two_ahead = 0;
    for (int k = 0; k < 12; k++) begin
      a_line = shared_line(110 + k, 0);
      hold_laddr[a_line] = 1'b1;
      a = look(0, jslot_of(0, 0, 0), 0, a_line);
      wait_outcome(a, "merge_install");
      for (int i = 0; i < 20; i++) m[i] = look(1, jslot_of(1, 0, i % 4), 0, a_line);
      wait_looked(m[0]);
      repeat (k) @(posedge clk);
      release_line(a_line);
      wait_done();
      for (int i = 0; i < 20; i++) begin
        expect_err(m[i], 1'b0, "merge_install");
        if (outcome[m[i]] == OUT_FILL) $fatal(1, "merge_install: lookup %0d allocated a second MSHR for the line", m[i]);
        offset = fill_tick[out_mshr[a]] - taken_tick[m[i]];
        if (outcome[m[i]] == OUT_WRITE && offset == 1) merged_one_ahead++;
        if (outcome[m[i]] == OUT_WRITE && offset == 2) merged_two_ahead++;
      end
    end
    $display("merge_install: %0d merges taken one cycle before their fill arrived, %0d two cycles before",
             merged_one_ahead, merged_two_ahead);
    if (merged_one_ahead == 0) $fatal(1, "merge_install: no merge in the cycle a fill arrived");
  endtask

  // Counterexample: after a rewrite, a lookup hits the old line before the sweep clears it
  task automatic phase_inval_pending();
    longint unsigned x;
    longint unsigned lines[$];
    int seq;
    int start;
    begin_phase("inval_pending");
    x = private_line(0, 5);
    look_alone(0, 1, x, OUT_FILL, "inval_pending");
    look_alone(0, 1, x, OUT_WRITE, "inval_pending, installed");
    lines = '{x};
    rewrite(lines, 1 << slot_id(0, 1), -1, 0);
    for (int i = 0; i < 24; i++) seq = look(0, jslot_of(0, 0, 1), 1, x);
    wait_done();
    look_alone(0, 1, x, OUT_FILL, "inval_pending, swept line misses");
    look_alone(0, 1, x, OUT_WRITE, "inval_pending, new line installed");

    // Shared table, every domain's slot 0 invalidated
    x = shared_line(130, 2);
    look_alone(4, 0, x, OUT_FILL, "inval_pending, shared");
    look_alone(5, 0, x, OUT_WRITE, "inval_pending, shared installed");
    lines = '{x};
    rewrite(lines, all_domains_slot(0), -1, 0);
    for (int i = 0; i < 24; i++) seq = look(i % NUM_DOMAINS, jslot_of(i % NUM_DOMAINS, 0, 0), 0, x);
    wait_done();
    look_alone(6, 0, x, OUT_FILL, "inval_pending, shared swept line misses");

    wait_done();
  endtask

  // Counterexample: a request after the rewrite merges into a fill that read old data
  task automatic phase_marked_mshr();
    longint unsigned x;
    longint unsigned lines[$];
    int a;
    int b;
    int start;
    begin_phase("marked_mshr");
    x = private_line(0, 9);
    hold_laddr[x] = 1'b1;
    a = look(0, jslot_of(0, 0, 0), 1, x);
    wait_outcome(a, "marked_mshr");
    expect_out(a, OUT_FILL, "marked_mshr");
    lines = '{x};
    rewrite(lines, 1 << slot_id(0, 1), -1, 0);
    start = cycle;
    while (regs_s_inval_pending != 0) begin
      @(posedge clk);
      if (cycle - start > SWEEP_CYCLES) $fatal(1, "marked_mshr: sweep not done while the fill waits");
    end
    b = look(0, jslot_of(0, 0, 1), 1, x);
    wait_outcome(b, "marked_mshr, request after the rewrite merged into the marked MSHR");
    expect_out(b, OUT_UNCACHED, "marked_mshr, request after the rewrite");
    release_line(x);
    wait_done();
    look_alone(0, 1, x, OUT_FILL, "marked_mshr, marked fill not installed");
    look_alone(0, 1, x, OUT_WRITE, "marked_mshr, new line installed");

    // The same through a slot register rewrite that grows the extent
    x = slot_lbase(slot_id(2, 3)) + extent_lines(slot_id(2, 3)) - 1;
    hold_laddr[x] = 1'b1;
    a = look(2, jslot_of(2, 0, 0), 3, x);
    wait_outcome(a, "marked_mshr, rewrite");
    lines = '{x};
    rewrite(lines, 1 << slot_id(2, 3), slot_id(2, 3), 110);
    while (regs_s_inval_pending != 0) @(posedge clk);
    b = look(2, jslot_of(2, 0, 1), 3, x);
    wait_outcome(b, "marked_mshr, slot rewrite, request merged into the marked MSHR");
    expect_out(b, OUT_UNCACHED, "marked_mshr, slot rewrite");
    release_line(x);
    wait_done();
    look_alone(2, 3, x, OUT_FILL, "marked_mshr, slot rewrite, not installed");
    look_alone(2, 3, slot_lbase(slot_id(2, 3)) + extent_lines(slot_id(2, 3)) - 1, OUT_FILL,
               "marked_mshr, grown extent");
  endtask

  // Counterexample: domain 1 merges into domain 0's fill, and domain 0's read fails
  task automatic phase_err_owner();
    longint unsigned x;
    int a;
    int b;
    int c;
    int e;
    begin_phase("err_owner");
    x = shared_line(120, 3);
    hold_laddr[x] = 1'b1;
    err_next[x] = 1;
    a = look(0, jslot_of(0, 0, 0), 0, x);
    b = look(0, jslot_of(0, 0, 0), 0, x);
    c = look(1, jslot_of(1, 0, 0), 0, x);
    e = look(0, jslot_of(0, 1, 0), 0, x);
    wait_outcome(a, "err_owner");
    wait_looked(e);
    repeat (20) @(posedge clk);
    expect_out(a, OUT_FILL, "err_owner, allocator");
    expect_out(b, OUT_NONE, "err_owner, same job merged");
    expect_out(c, OUT_NONE, "err_owner, other domain merged");
    expect_out(e, OUT_NONE, "err_owner, other job of the domain merged");
    release_line(x);
    wait_done();
    expect_err(a, 1'b1, "err_owner, allocator sees its error");
    expect_out(b, OUT_WRITE, "err_owner, same job gets an error write");
    expect_err(b, 1'b1, "err_owner, same job gets an error write");
    expect_out(c, OUT_UNCACHED, "err_owner, other domain reads again");
    expect_err(c, 1'b0, "err_owner, other domain reads again");
    expect_out(e, OUT_UNCACHED, "err_owner, other job reads again");
    expect_err(e, 1'b0, "err_owner, other job reads again");
    look_alone(2, 0, x, OUT_FILL, "err_owner, errored fill not installed");
    look_alone(2, 0, x, OUT_WRITE, "err_owner, good fill installed");

    // Failed MSHR takes no new waiter
    x = shared_line(121, 3);
    hold_laddr[x] = 1'b1;
    err_next[x] = 1;
    a = look(0, jslot_of(0, 0, 1), 0, x);
    b = look(3, jslot_of(3, 0, 1), 0, x);
    wait_outcome(a, "err_owner, second");
    repeat (10) @(posedge clk);
    release_line(x);
    for (int i = 0; i < 12; i++) void'(look(4, jslot_of(4, 0, i % 4), 0, x));
    wait_done();
    expect_err(b, 1'b0, "err_owner, other domain after a failed fill");
  endtask

  // Counterexample: domain 0 aborts while domain 1 waits in its MSHR. The cache
  // sees no abort, so every line must still be written.
  task automatic phase_abort_alloc();
    longint unsigned x;
    int a;
    int b;
    begin_phase("abort_alloc");
    x = shared_line(125, 0);
    hold_laddr[x] = 1'b1;
    a = look(0, jslot_of(0, 0, 0), 0, x);
    b = look(1, jslot_of(1, 0, 0), 0, x);
    wait_outcome(a, "abort_alloc");
    wait_looked(b);
    // Domain 0 issues nothing more for the aborted job; both domains go on
    for (int i = 0; i < 8; i++) void'(look(1, jslot_of(1, 0, 0), 0, shared_line(126 + i, 0)));
    for (int i = 0; i < 8; i++) void'(look(0, jslot_of(0, 0, 1), 0, shared_line(126 + i, 1)));
    repeat (50) @(posedge clk);
    release_line(x);
    wait_done();
    expect_out(b, OUT_WRITE, "abort_alloc, waiter of the other domain");
    expect_err(b, 1'b0, "abort_alloc, waiter of the other domain");
    expect_err(a, 1'b0, "abort_alloc, allocator's line");
  endtask

  // Counterexample: domain 1's waiter belongs to an aborted job
  task automatic phase_abort_waiter();
    longint unsigned x;
    int a;
    int b;
    int c;
    begin_phase("abort_waiter");
    x = shared_line(127, 0);
    hold_laddr[x] = 1'b1;
    a = look(0, jslot_of(0, 0, 0), 0, x);
    b = look(1, jslot_of(1, 0, 0), 0, x);
    c = look(2, jslot_of(2, 0, 0), 0, x);
    wait_outcome(a, "abort_waiter");
    wait_looked(c);
    for (int i = 0; i < 8; i++) void'(look(1, jslot_of(1, 0, 1), 0, shared_line(140 + i, 0)));
    repeat (50) @(posedge clk);
    release_line(x);
    wait_done();
    expect_out(b, OUT_WRITE, "abort_waiter, aborted job's waiter");
    expect_out(c, OUT_WRITE, "abort_waiter, waiter behind it");
  endtask

  // Invalidations while fills are in flight, with random traffic
  task automatic phase_inval_fill();
    longint unsigned lines[$];
    int kind;
    int d;
    begin_phase("inval_fill");
    random_errors();
    set_rates(80, 80, 70, 70);
    lat_min = 20;
    lat_max = 250;
    for (int round = 0; round < 40; round++) begin
      random_rows(120, NUM_DOMAINS - 1);
      repeat ($urandom_range(50, 400)) @(posedge clk);
      lines.delete();
      kind = $urandom_range(0, 3);
      d = $urandom_range(0, NUM_DOMAINS - 1);
      case (kind)
        0: begin
          for (int k = 0; k < 6; k++) lines.push_back(shared_line($urandom_range(4, 9), $urandom_range(0, 7)));
          rewrite(lines, all_domains_slot(0), -1, 0);
        end
        1: begin
          for (int k = 0; k < 8; k++) lines.push_back(private_line(d, $urandom_range(0, 40)));
          rewrite(lines, 1 << slot_id(d, 1), -1, 0);
        end
        2: begin
          for (int k = 0; k < 17; k++) lines.push_back(INT8_LBASE + k);
          rewrite(lines, all_domains_slot(2), -1, 0);
        end
        default: begin
          // Register rewrite alone, no memory change
          rewrite(lines, 1 << slot_id(d, 3), slot_id(d, 3), $urandom_range(100, 110));
        end
      endcase
    end
    wait_done();
  endtask

  // First and last lines of odd extents are swept
  task automatic phase_extent();
    longint unsigned lines[$];
    int sid;
    begin_phase("extent");
    sid = slot_id(5, 3);
    lines = '{INT8_LBASE, INT8_LBASE + 15, INT8_LBASE + 16, slot_lbase(sid), slot_lbase(sid) + 111,
              slot_lbase(sid) + 112};
    if (extent_lines(slot_id(5, 2)) != 17 || extent_lines(sid) != 113) $fatal(1, "tb: extent setup");
    for (int i = 0; i < 3; i++) look_alone(5, 2, lines[i], OUT_FILL, "extent, INT8 install");
    for (int i = 3; i < 6; i++) look_alone(5, 3, lines[i], OUT_FILL, "extent, BF16 install");
    for (int i = 0; i < 3; i++) look_alone(1, 2, lines[i], OUT_WRITE, "extent, INT8 hit");
    for (int i = 3; i < 6; i++) look_alone(5, 3, lines[i], OUT_WRITE, "extent, BF16 hit");
    rewrite(lines, all_domains_slot(2) | (1 << sid), -1, 0);
    wait_done();
    for (int i = 0; i < 3; i++) look_alone(5, 2, lines[i], OUT_FILL, "extent, INT8 line swept");
    for (int i = 3; i < 6; i++) look_alone(5, 3, lines[i], OUT_FILL, "extent, BF16 line swept");
  endtask

  // A slot at the top of the address space whose ROWS is rewritten so that its
  // extent runs past 2**48. Writes to a slot without VALID are not checked, so
  // the sweep sees such an extent and must still clear the lines from the base
  // up. A rewrite to zero rows must end its sweep as well.
  task automatic phase_extent_end();
    longint unsigned lbase;
    longint unsigned lines[$];
    longint unsigned none[$];
    int sid;
    int start;
    begin_phase("extent_end");
    sid = slot_id(6, 3);
    lbase = (longint'(1) << LINE_ADDR_W) - 40;
    set_slot(sid, lbase, 20, 128, 32, FMT_BF16);
    if (slot_lbase(sid) + extent_lines(sid) != (longint'(1) << LINE_ADDR_W) - 1) $fatal(1, "tb: extent_end setup");
    lines = '{lbase, lbase + 20, lbase + 38};
    foreach (lines[i]) look_alone(6, 3, lines[i], OUT_FILL, "extent_end, install");
    foreach (lines[i]) look_alone(6, 3, lines[i], OUT_WRITE, "extent_end, hit");

    rewrite(lines, 1 << sid, sid, 1000);
    start = cycle;
    while (regs_s_inval_pending[sid] && cycle - start <= SWEEP_BOUND) @(posedge clk);
    if (regs_s_inval_pending[sid])
      $fatal(1, "extent_end: sweep of an extent past 2**48 not done in %0d cycles", SWEEP_BOUND);
    wait_done();
    foreach (lines[i]) look_alone(6, 3, lines[i], OUT_FILL, "extent_end, line below 2**48 swept");

    rewrite(none, 1 << sid, sid, 0);
    start = cycle;
    while (regs_s_inval_pending[sid] && cycle - start <= SWEEP_BOUND) @(posedge clk);
    if (regs_s_inval_pending[sid])
      $fatal(1, "extent_end: sweep of a slot with no rows not done in %0d cycles", SWEEP_BOUND);
    rewrite(none, 1 << sid, sid, 20);
    wait_done();
    foreach (lines[i]) look_alone(6, 3, lines[i], OUT_FILL, "extent_end, lines swept with 20 rows again");
  endtask

  // A sweep clears its own extent and nothing next to it. Two private slots
  // are moved for the phase so that one table ends on the line below the
  // swept extent and the other starts on the line after it.
  task automatic phase_extent_outside();
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned swept[$];
    longint unsigned none[$];
    int sid;
    int after_sid;
    int before_sid;
    begin_phase("extent_outside");
    sid = slot_id(5, 3);
    after_sid = slot_id(6, 1);
    before_sid = slot_id(7, 1);
    lo = slot_lbase(sid);
    hi = lo + extent_lines(sid);
    set_slot(after_sid, hi, 64, 64, 16, FMT_FP32);
    set_slot(before_sid, lo - 16, 16, 64, 16, FMT_FP32);
    rewrite(none, (1 << sid) | (1 << after_sid) | (1 << before_sid), -1, 0);
    wait_done();

    swept = '{lo + 1, hi - 2};
    foreach (swept[i]) look_alone(5, 3, swept[i], OUT_FILL, "extent_outside, install inside");
    look_alone(6, 1, hi, OUT_FILL, "extent_outside, install after");
    look_alone(7, 1, lo - 1, OUT_FILL, "extent_outside, install before");
    foreach (swept[i]) look_alone(5, 3, swept[i], OUT_WRITE, "extent_outside, hit inside");
    look_alone(6, 1, hi, OUT_WRITE, "extent_outside, hit after");
    look_alone(7, 1, lo - 1, OUT_WRITE, "extent_outside, hit before");

    rewrite(swept, 1 << sid, -1, 0);
    wait_done();
    foreach (swept[i]) look_alone(5, 3, swept[i], OUT_FILL, "extent_outside, line inside swept");
    look_alone(6, 1, hi, OUT_WRITE, "extent_outside, line after the extent kept");
    look_alone(7, 1, lo - 1, OUT_WRITE, "extent_outside, line before the extent kept");

    set_slot(after_sid, PRIV_LBASE + 6 * PRIV_LSTEP, 4096, 64, 16, FMT_FP32);
    set_slot(before_sid, PRIV_LBASE + 7 * PRIV_LSTEP, 4096, 64, 16, FMT_FP32);
  endtask

  // Reset in mid-traffic, a lookup right after it, and reset empties the cache
  task automatic phase_reset();
    longint unsigned x;
    longint unsigned lines[$];
    begin_phase("reset");
    random_errors();
    set_rates(80, 80, 70, 80);
    lat_min = 5;
    lat_max = 100;
    random_rows(1500, NUM_DOMAINS - 1);
    repeat (2500) @(posedge clk);
    do_reset(3);
    x = shared_line(200, 0);
    look_alone(1, 0, x, OUT_FILL, "reset, first lookup after reset");
    look_alone(1, 0, x, OUT_WRITE, "reset, installed");
    random_rows(800, NUM_DOMAINS - 1);
    wait_done();
    look_alone(2, 0, x, OUT_WRITE, "reset, hot line");
    do_reset(2);
    look_alone(2, 0, x, OUT_FILL, "reset, cache empty after reset");
    // Reset while an invalidation is pending
    lines = '{x};
    rewrite(lines, all_domains_slot(0), -1, 0);
    do_reset(2);
    look_alone(2, 0, x, OUT_FILL, "reset, after a reset that cut an invalidation");
  endtask

  // Hits on installed lines go on while a fill is held, and a lookup of the held line waits in its MSHR
  task automatic phase_hit_under_fill();
    longint unsigned x;
    longint unsigned hot[$];
    int a;
    int m[6];
    int h[$];
    begin_phase("hit_under_fill");
    x = shared_line(190, 5);
    for (int t = 0; t < 3; t++) hot.push_back(shared_line(190, t));
    for (int st = 191; st < 196; st++) hot.push_back(shared_line(st, 0));
    foreach (hot[i]) look_alone(i % 4, 0, hot[i], OUT_FILL, "hit_under_fill, hot line");
    hold_laddr[x] = 1'b1;
    a = look(0, jslot_of(0, 0, 0), 0, x);
    wait_outcome(a, "hit_under_fill, held line");
    expect_out(a, OUT_FILL, "hit_under_fill, held line");
    for (int i = 0; i < 6; i++) m[i] = look(1 + i % 3, jslot_of(1 + i % 3, 0, i / 3), 0, x);
    for (int i = 0; i < 60; i++) h.push_back(look(i % NUM_DOMAINS, jslot_of(i % NUM_DOMAINS, 1, 0), 0, hot[i % hot.size()]));
    foreach (h[i]) wait_outcome(h[i], "hit_under_fill, hit while the fill is held");
    repeat (20) @(posedge clk);
    foreach (h[i]) expect_out(h[i], OUT_WRITE, "hit_under_fill, hit while the fill is held");
    foreach (m[i]) expect_out(m[i], OUT_NONE, "hit_under_fill, merged into the held fill");
    release_line(x);
    wait_done();
    foreach (m[i]) begin
      expect_out(m[i], OUT_WRITE, "hit_under_fill, replay after the fill");
      expect_err(m[i], 1'b0, "hit_under_fill, replay after the fill");
    end
    look_alone(3, 0, x, OUT_WRITE, "hit_under_fill, held line installed");
    foreach (hot[i]) look_alone(2, 0, hot[i], OUT_WRITE, "hit_under_fill, hot lines stay");
  endtask

  // rob_cache_wr_ready held low for long bursts while R beats take the banks.
  // Hits back up, the lookup pipeline has to stall, and nothing is lost.
  task automatic phase_wr_stall();
    longint unsigned hot[$];
    int r;
    int d;
    int stalls;
    int hold_cycles;
    begin_phase("wr_stall");
    way_mask[7] = 4'b0000;
    for (int k = 0; k < 16; k++) hot.push_back(shared_line(150 + k, 0));
    foreach (hot[i]) look_alone(i % 4, 0, hot[i], OUT_FILL, "wr_stall, hot line");
    lat_min = 1;
    lat_max = 6;
    for (int k = 0; k < 2500; k++) begin
      r = $urandom_range(0, 99);
      d = $urandom_range(0, 3);
      if (r < 55) void'(look(d, jslot_of(d, 0, k % 4), 0, hot[$urandom_range(0, hot.size() - 1)]));
      else if (r < 80) void'(look(7, jslot_of(7, 0, k % 4), 1, private_line(7, $urandom_range(0, 200))));
      else if (r < 90) void'(add_row(d, jslot_of(d, 1, k % 4), 0, shared_line($urandom_range(160, 163), $urandom_range(0, 5)), 2));
      else void'(look(d, jslot_of(d, 1, k % 4), 1, private_line(d, $urandom_range(0, 30))));
    end
    stalls = 0;
    // The write port is held and released at the falling edge, away from the sampling edge
    for (int burst = 0; burst < 24 && row_q.size() > 0; burst++) begin
      @(negedge clk);
      wr_stop = 1'b1;
      hold_cycles = (burst % 3 == 0) ? $urandom_range(200, 400) : $urandom_range(5, 80);
      for (int c = 0; c < hold_cycles; c++) begin
        @(posedge clk);
        if (c > 50 && rob_lookup_valid && !cache_lookup_ready) begin
          stalls++;
          break;
        end
      end
      @(negedge clk);
      wr_stop = 1'b0;
      repeat ($urandom_range(1, 30)) @(posedge clk);
    end
    wait_done();
    if (stalls == 0) $fatal(1, "wr_stall: the lookup pipeline never stalled while cache writes were held back");
    $display("[%0d] wr_stall: lookup pipeline stalled in %0d write holds", cycle, stalls);
  endtask

  // Domain 0 floods its queue with replays of 16 fills of eight waiters while
  // domain 1 hits every cycle; domain 1's hits must be served in between.
  task automatic phase_rr_domain();
    longint unsigned held[$];
    longint unsigned hot[$];
    int replays[$];
    int hits[$];
    int last_replay;
    int first_replay;
    int interleaved;
    int worst;
    begin_phase("rr_domain");
    lat_min = 2;
    lat_max = 6;
    for (int k = 0; k < 8; k++) hot.push_back(shared_line(170 + k, 0));
    foreach (hot[i]) look_alone(1, 0, hot[i], OUT_FILL, "rr_domain, hot line");
    for (int m = 0; m < 16; m++) held.push_back(shared_line(200 + m, 1));
    foreach (held[m]) hold_laddr[held[m]] = 1'b1;
    foreach (held[m]) begin
      for (int w = 0; w < MSHR_WAITERS; w++) begin
        if (w == 0) void'(look(0, jslot_of(0, 0, 0), 0, held[m]));
        else replays.push_back(look(0, jslot_of(0, w / 4, w % 4), 0, held[m]));
      end
    end
    wait_looked(replays[$]);
    repeat (20) @(posedge clk);
    foreach (replays[i]) expect_out(replays[i], OUT_NONE, "rr_domain, merged waiter");
    for (int i = 0; i < 120; i++) hits.push_back(look(1, jslot_of(1, 0, i % 4), 0, hot[i % hot.size()]));
    hold_laddr.delete();
    wait_done();
    first_replay = cycle;
    last_replay = 0;
    foreach (replays[i]) begin
      expect_out(replays[i], OUT_WRITE, "rr_domain, replay");
      if (wr_cycle_of[replays[i]] < first_replay) first_replay = wr_cycle_of[replays[i]];
      if (wr_cycle_of[replays[i]] > last_replay) last_replay = wr_cycle_of[replays[i]];
    end
    interleaved = 0;
    worst = 0;
    foreach (hits[i]) begin
      expect_out(hits[i], OUT_WRITE, "rr_domain, hit of the other domain");
      if (wr_cycle_of[hits[i]] > first_replay && wr_cycle_of[hits[i]] < last_replay) interleaved++;
    end
    $display("[%0d] rr_domain: %0d replays from cycle %0d to %0d, %0d of %0d hits of domain 1 written in between",
             cycle, replays.size(), first_replay, last_replay, interleaved, hits.size());
    if (last_replay - first_replay < replays.size() / 2)
      $fatal(1, "tb: rr_domain replays spread over only %0d cycles", last_replay - first_replay);
    if (interleaved * 4 < (last_replay - first_replay) / 2)
      $fatal(1, "rr_domain: only %0d hits of domain 1 written in the %0d cycles of domain 0's replays", interleaved,
             last_replay - first_replay);
  endtask

  // Every cache write returns exactly one tag of its domain: hits, replays and
  // error writes, with random write back-pressure, across all domains
  task automatic phase_tag_free();
    longint unsigned x;
    int seq[$];
    int d;
    begin_phase("tag_free");
    set_rates(90, 85, 40, 90);
    lat_min = 2;
    lat_max = 40;
    for (int k = 0; k < 12; k++) begin
      x = shared_line(230 + k % 6, k / 6);
      if (k % 3 == 0) err_next[x] = 1;
      hold_laddr[x] = 1'b1;
      for (int w = 0; w < MSHR_WAITERS + 2; w++) begin
        d = (w < 3) ? 0 : w % NUM_DOMAINS;
        seq.push_back(look(d, jslot_of(d, 0, k % 2), 0, x));
      end
    end
    wait_looked(seq[$]);
    repeat (10) @(posedge clk);
    hold_laddr.delete();
    random_rows(1500, NUM_DOMAINS - 1);
    wait_done();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (tag_free_d[d] != writes_d[d])
        $fatal(1, "tag_free: domain %0d took %0d cache writes and got %0d tags back", d, writes_d[d], tag_free_d[d]);
      $display("[%0d] tag_free: domain %0d, %0d lookups, %0d reads, %0d cache writes, %0d tags returned", cycle, d,
               lookups_d[d], reads_d[d], writes_d[d], tag_free_d[d]);
    end
  endtask

  // A sweep ends within 1,024 cycles while hits arrive every cycle
  task automatic phase_sweep_load();
    longint unsigned lines[$];
    int start;
    begin_phase("sweep_load");
    for (int k = 0; k < 4; k++) lines.push_back(shared_line(20 + 60 * k, 1));
    foreach (lines[i]) look_alone(2, 0, lines[i], OUT_FILL, "sweep_load, line in the swept extent");
    for (int k = 0; k < 4; k++) look_alone(1, 1, private_line(1, k), OUT_FILL, "sweep_load, hot lines");
    for (int k = 0; k < 1600; k++) void'(look(1, jslot_of(1, 0, 2), 1, private_line(1, k % 4)));
    repeat (100) @(posedge clk);
    rewrite(lines, 1 << slot_id(2, 0), -1, 0);
    start = cycle;
    while (regs_s_inval_pending[slot_id(2, 0)] && cycle - start <= SWEEP_BOUND) @(posedge clk);
    if (regs_s_inval_pending[slot_id(2, 0)])
      $fatal(1, "sweep_load: sweep under full lookup load not done in %0d cycles (%0d lookups still queued)",
             SWEEP_BOUND, row_q.size());
    wait_done();
    foreach (lines[i]) look_alone(2, 0, lines[i], OUT_FILL, "sweep_load, swept line misses");
  endtask

  // The slot moves onto installed lines while its first sweep runs and is
  // invalidated again. The pending bit stays set and the last sweep clears the new extent.
  task automatic phase_sweep_rerequest();
    longint unsigned moved[$];
    longint unsigned none[$];
    int sid;
    int start;
    int delays[3];
    begin_phase("sweep_rerequest");
    sid = slot_id(3, 1);
    delays = '{8, 60, 150};
    foreach (delays[round]) begin
      for (int k = 0; k < 4; k++) look_alone(3, 1, private_line(3, 32 * k + round), OUT_FILL, "sweep_rerequest, old extent");
      moved.delete();
      for (int k = 0; k < 8; k++) moved.push_back(shared_line((32 * k + 3 + 7 * round) % CACHE_SETS, 2 + round));
      foreach (moved[i]) look_alone(1, 0, moved[i], OUT_FILL, "sweep_rerequest, lines the slot moves onto");
      foreach (moved[i]) look_alone(1, 0, moved[i], OUT_WRITE, "sweep_rerequest, lines the slot moves onto");

      // First request on the old registers
      rewrite(none, 1 << sid, -1, 0);
      repeat (delays[round]) @(posedge clk);
      if (!regs_s_inval_pending[sid])
        $fatal(1, "tb: sweep_rerequest, first sweep done within %0d cycles", delays[round]);

      // The slot moves and its new extent changes in memory while the first sweep runs
      look_pause = 1'b1;
      @(negedge clk);
      while (rob_lookup_valid) @(negedge clk);
      set_slot(sid, SHARED_LBASE, 16384, 64, 16, FMT_FP32);
      foreach (moved[i]) mem_ver[moved[i]] = version_of(moved[i]) + 1;
      regs_s_inval = 1 << sid;
      @(negedge clk);
      regs_s_inval = '0;
      look_pause = 1'b0;

      // Lookups through the moved slot go uncached until the last sweep is done
      foreach (moved[i]) void'(look(3, jslot_of(3, 0, i % 4), 1, moved[i]));
      start = cycle;
      while (regs_s_inval_pending[sid]) begin
        @(posedge clk);
        if (cycle - start > SWEEP_CYCLES) $fatal(1, "sweep_rerequest: invalidation still pending");
      end
      wait_done();
      foreach (moved[i]) look_alone(1, 0, moved[i], OUT_FILL, "sweep_rerequest, line of the new extent swept");
      foreach (moved[i]) look_alone(3, 1, moved[i], OUT_WRITE, "sweep_rerequest, new line installed");

      // Back to the old registers for the next round
      set_slot(sid, PRIV_LBASE + 3 * PRIV_LSTEP, 4096, 64, 16, FMT_FP32);
      rewrite(none, 1 << sid, -1, 0);
      wait_done();
    end
  endtask

  string test_name;
  int unsigned seed;

  task automatic run_phase(input string name);
    case (name)
      "random":        phase_random();
      "mshr_full":     phase_mshr_full();
      "waiters":       phase_waiters();
      "mask_empty":    phase_mask_empty();
      "waymask":       phase_waymask();
      "lru":           phase_lru();
      "hit_fill":      phase_hit_fill();
      "merge_install": phase_merge_install();
      "inval_pending": phase_inval_pending();
      "marked_mshr":   phase_marked_mshr();
      "err_owner":     phase_err_owner();
      "abort_alloc":   phase_abort_alloc();
      "abort_waiter":  phase_abort_waiter();
      "inval_fill":    phase_inval_fill();
      "hit_under_fill": phase_hit_under_fill();
      "wr_stall":      phase_wr_stall();
      "rr_domain":     phase_rr_domain();
      "tag_free":      phase_tag_free();
      "sweep_load":    phase_sweep_load();
      "sweep_rerequest": phase_sweep_rerequest();
      "extent":        phase_extent();
      "extent_end":    phase_extent_end();
      "extent_outside": phase_extent_outside();
      "reset":         phase_reset();
      default:         $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    string phases[$];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    cycle = 0;
    next_seq = 0;
    events_total = 0;
    regs_s_inval = '0;
    default_config();
    set_rates(100, 100, 100, 100);
    lat_min = 2;
    lat_max = 12;
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // The sweep bandwidth case runs last, so a failure there leaves the others checked
    phases = '{"mshr_full", "waiters", "mask_empty", "waymask", "lru", "hit_under_fill", "hit_fill", "merge_install",
               "inval_pending", "marked_mshr", "err_owner", "abort_alloc", "abort_waiter", "extent", "extent_end",
               "extent_outside", "wr_stall", "rr_domain", "tag_free", "sweep_rerequest", "random", "inval_fill", "reset",
               "sweep_load"};
    if ($value$plusargs("TEST=%s", test_name)) begin
      phases = '{test_name};
    end
    foreach (phases[i]) run_phase(phases[i]);

    $display("%0d lookups: %0d cache writes without error, %0d fills, %0d uncached reads, %0d errors delivered",
             next_seq, hits_total, fills_total, uncached_total, errors_total);
    $display("%0d cycles in which a cache write waited for an R beat written into its bank", bank_waits);
    $display("%0d invalidation offers, %0d of them offered again", offers_total, reoffers_total);
    if (test_name == "" && reoffers_total == 0) $fatal(1, "no slot was offered again");
    $display("TEST PASSED");
    $finish;
  end

endmodule
