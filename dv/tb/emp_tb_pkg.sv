// Testbench package: shared definitions, model imports, memory store and test environment
package emp_tb_pkg;
  `include "emp_defs.vh"
  `include "emp_regmap.vh"
  `include "emp_model_dpi.svh"

  localparam PAGE_BYTES = 1 << PAGE_OFS_W;
  localparam PRIV = 3'b001;
  localparam USER = 3'b000;
  localparam IDLE_TIMEOUT = 400000;
  localparam GUARD_BYTES = 64;
  localparam WIN0_BASE = 48'h0001_0000_0000;
  localparam WIN0_SIZE = 48'h0000_0100_0000;
  localparam WIN1_BASE = 48'h8000_0000_0000;
  localparam WIN1_SIZE = 48'h0000_0010_0000;
  localparam TABLE_BASE = 48'h0002_0000_0000;
  localparam TABLE_DOMAIN_SPAN = 48'h0000_1000_0000;
  localparam TABLE_SLOT_SPAN = 48'h0000_0400_0000;

  // Memory image, configuration and statistics shared by the AXI memory and the testbench
  class emp_mem_store;
    // Memory image, one entry per 64-byte line
    logic [LINE_BITS-1:0] lines [logic [41:0]];

    // Address-computed backing for large tables
    bit                pattern_on = 1'b0;
    logic [ADDR_W-1:0] pattern_base = '0;
    logic [ADDR_W:0]   pattern_size = '0;

    // Knobs
    bit          backpressure = 1'b1;
    bit          trace = 1'b0;
    int          print_limit = 16;
    int unsigned ar_stall_pct = 30;
    int unsigned aw_stall_pct = 30;
    int unsigned w_stall_pct = 30;
    int unsigned r_gap_pct = 20;
    int unsigned b_delay_max = 30;
    int unsigned lat_min = 20;
    int unsigned lat_max = 120;

    // Latency regions
    logic [ADDR_W-1:0] lat_base [$];
    logic [ADDR_W:0]   lat_size [$];
    int unsigned       lat_lo [$];
    int unsigned       lat_hi [$];

    // Write response delay by burst address
    logic [ADDR_W-1:0] wlat_base [$];
    logic [ADDR_W:0]   wlat_size [$];
    int unsigned       wlat_lo [$];
    int unsigned       wlat_hi [$];

    // Error injection by line region and by beat of a burst
    logic [ADDR_W-1:0] rerr_base [$];
    logic [ADDR_W:0]   rerr_size [$];
    logic [1:0]        rerr_resp [$];
    int                rerr_domain [$];
    logic [ADDR_W-1:0] werr_base [$];
    logic [ADDR_W:0]   werr_size [$];
    logic [1:0]        werr_resp [$];
    logic [ADDR_W-1:0] berr_addr [$];
    int unsigned       berr_beat [$];
    logic [1:0]        berr_resp [$];

    // Extents a domain may touch, empty when lo equals hi
    logic [ADDR_W:0] win_lo [NUM_DOMAINS][WINDOWS_PER_DOMAIN];
    logic [ADDR_W:0] win_hi [NUM_DOMAINS][WINDOWS_PER_DOMAIN];
    logic [ADDR_W:0] ext_lo [NUM_DOMAINS][SLOTS_PER_DOMAIN];
    logic [ADDR_W:0] ext_hi [NUM_DOMAINS][SLOTS_PER_DOMAIN];
    bit              ext_writable [NUM_DOMAINS][SLOTS_PER_DOMAIN];
    logic [DOMAIN_W-1:0] queue_domain [NUM_QUEUES];

    // Statistics
    longint unsigned cycle = 0;
    longint unsigned r_beats = 0;
    longint unsigned w_beats = 0;
    longint unsigned ar_count = 0;
    longint unsigned aw_count = 0;
    int              rd_outstanding = 0;
    int              rd_outstanding_max = 0;
    int              rd_error_beats = 0;

    // Traffic by read domain and by write queue
    longint unsigned ar_bytes_dom [NUM_DOMAINS];
    longint unsigned ar_count_dom [NUM_DOMAINS];
    longint unsigned r_beats_dom [NUM_DOMAINS];
    int              rd_out_dom [NUM_DOMAINS];
    int              rd_out_dom_peak [NUM_DOMAINS];
    longint unsigned aw_count_q [NUM_QUEUES];
    longint unsigned b_count_q [NUM_QUEUES];
    int              wr_out_q [NUM_QUEUES];

    // Read bursts starting in watched ranges
    logic [ADDR_W:0] ar_watch_lo [$];
    logic [ADDR_W:0] ar_watch_hi [$];
    int unsigned     ar_watch_hits [$];
    int unsigned     ar_watch_beats [$];
    int              ar_watch_out [$];
    int              ar_watch_lines_out [$];
    int              ar_watch_lines_peak [$];

    // Read bursts in handshake order, kept while read_log is set
    bit              read_log = 1'b0;
    logic [5:0]      rlog_id [$];
    logic [ADDR_W-1:0] rlog_addr [$];
    int unsigned     rlog_beats [$];

    // Write bursts in handshake order, kept while write_log is set
    bit              write_log = 1'b0;
    logic [5:0]      wlog_id [$];
    logic [ADDR_W-1:0] wlog_addr [$];
    int unsigned     wlog_beats [$];
    longint unsigned wlog_aw_cycle [$];
    longint unsigned wlog_done_cycle [$];
    longint unsigned wlog_b_cycle [$];
    logic [1:0]      wlog_resp [$];
    logic [AXI_STRB_W-1:0] wlog_strb [$];
    int unsigned     wlog_strb_first [$];

    // Handshakes stamped with the clock edge they complete at, counted as the testbench cycle.
    // Read bursts are kept while edge_log is set.
    bit                edge_log = 1'b0;
    longint unsigned   elog_ar_edge [$];
    logic [5:0]        elog_ar_id [$];
    logic [ADDR_W-1:0] elog_ar_addr [$];
    int unsigned       elog_ar_beats [$];
    longint unsigned   last_r_edge [NUM_DOMAINS];
    longint unsigned   apb_write_edge = 0;
    longint unsigned   irq_rise_edge [NUM_QUEUES];
    logic [NUM_QUEUES-1:0] irq_level = '0;

    function void edge_ar(input longint unsigned at, input logic [5:0] id, input logic [ADDR_W-1:0] addr,
                          input logic [7:0] len);
      if (!edge_log) return;
      elog_ar_edge.push_back(at);
      elog_ar_id.push_back(id);
      elog_ar_addr.push_back(addr);
      elog_ar_beats.push_back(int'(len) + 1);
    endfunction

    function void edge_r_last(input longint unsigned at, input logic [5:0] id);
      last_r_edge[id[AXI_ID_W-1:AXI_SUB_W]] = at;
    endfunction

    function void edge_apb_write(input longint unsigned at);
      apb_write_edge = at;
    endfunction

    function void edge_irq(input longint unsigned at, input logic [NUM_QUEUES-1:0] irq);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (irq[q] === 1'b1 && !irq_level[q]) irq_rise_edge[q] = at;
        irq_level[q] = irq[q] === 1'b1;
      end
    endfunction

    function int unsigned urand(input int unsigned n);
      return (n == 0) ? 0 : ($urandom % n);
    endfunction

    function int unsigned urange(input int unsigned lo, input int unsigned hi);
      return lo + urand(hi - lo + 1);
    endfunction

    function logic [31:0] hash32(input logic [ADDR_W-1:0] addr, input int unsigned salt);
      logic [31:0] x;
      x = addr[31:0] ^ ({16'd0, addr[47:32]} * 32'h9E37_79B1) ^ (salt * 32'h85EB_CA6B);
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      x = x * 32'h297A_2D39;
      x = x ^ (x >> 15);
      return x;
    endfunction

    // BF16 values with exponents 120 to 135, a pure function of the line address
    function logic [LINE_BITS-1:0] pattern_line(input logic [ADDR_W-1:0] addr);
      logic [LINE_BITS-1:0] v;
      logic [31:0] h;
      for (int e = 0; e < LINE_BYTES / 2; e++) begin
        h = hash32({addr[ADDR_W-1:LINE_OFS_W], 6'd0}, e);
        v[16*e+:16] = {h[0], 8'd120 + {4'd0, h[11:8]}, h[22:16]};
      end
      return v;
    endfunction

    function logic [LINE_BITS-1:0] read_line(input logic [ADDR_W-1:0] addr);
      logic [41:0] key;
      key = addr[ADDR_W-1:LINE_OFS_W];
      if (lines.exists(key)) return lines[key];
      if (pattern_on && {1'b0, addr} >= {1'b0, pattern_base} &&
          {1'b0, addr} < {1'b0, pattern_base} + pattern_size)
        return pattern_line(addr);
      return '0;
    endfunction

    function logic [63:0] read64(input logic [ADDR_W-1:0] addr);
      logic [LINE_BITS-1:0] line;
      line = read_line(addr);
      return line[64*addr[5:3]+:64];
    endfunction

    function void write64(input logic [ADDR_W-1:0] addr, input logic [63:0] data);
      logic [LINE_BITS-1:0] line;
      line = read_line(addr);
      line[64*addr[5:3]+:64] = data;
      lines[addr[ADDR_W-1:LINE_OFS_W]] = line;
    endfunction

    function int first_line(output logic [41:0] key);
      return lines.first(key);
    endfunction

    function int next_line(inout logic [41:0] key);
      return lines.next(key);
    endfunction

    function int num_lines();
      return lines.num();
    endfunction

    // Configuration from the testbench
    function void set_pattern(input bit on, input logic [ADDR_W-1:0] base,
                                        input logic [ADDR_W:0] size);
      pattern_on = on;
      pattern_base = base;
      pattern_size = size;
    endfunction

    function void set_backpressure(input bit on);
      backpressure = on;
    endfunction

    function void set_latency(input int unsigned lo, input int unsigned hi);
      lat_min = lo;
      lat_max = hi;
    endfunction

    function void add_latency_region(input logic [ADDR_W-1:0] base, input logic [ADDR_W:0] size,
                                               input int unsigned lo, input int unsigned hi);
      lat_base.push_back(base);
      lat_size.push_back(size);
      lat_lo.push_back(lo);
      lat_hi.push_back(hi);
    endfunction

    function void add_write_latency_region(input logic [ADDR_W-1:0] base, input logic [ADDR_W:0] size,
                                           input int unsigned lo, input int unsigned hi);
      wlat_base.push_back(base);
      wlat_size.push_back(size);
      wlat_lo.push_back(lo);
      wlat_hi.push_back(hi);
    endfunction

    function void clear_latency_regions();
      lat_base.delete();
      lat_size.delete();
      lat_lo.delete();
      lat_hi.delete();
      wlat_base.delete();
      wlat_size.delete();
      wlat_lo.delete();
      wlat_hi.delete();
    endfunction

    // Returns the index of the new range for ar_watch_hits
    function int watch_reads(input logic [ADDR_W-1:0] base, input logic [ADDR_W:0] size);
      ar_watch_lo.push_back({1'b0, base});
      ar_watch_hi.push_back({1'b0, base} + size);
      ar_watch_hits.push_back(0);
      ar_watch_beats.push_back(0);
      ar_watch_out.push_back(0);
      ar_watch_lines_out.push_back(0);
      ar_watch_lines_peak.push_back(0);
      return ar_watch_hits.size() - 1;
    endfunction

    function void count_read(input logic [AXI_ID_W-1:0] id, input logic [ADDR_W-1:0] addr, input logic [7:0] len);
      logic [DOMAIN_W-1:0] d;
      d = id[AXI_ID_W-1:AXI_SUB_W];
      ar_bytes_dom[d] += (longint'(len) + 1) * LINE_BYTES;
      ar_count_dom[d]++;
      rd_out_dom[d]++;
      if (rd_out_dom[d] > rd_out_dom_peak[d]) rd_out_dom_peak[d] = rd_out_dom[d];
      if (read_log) begin
        rlog_id.push_back(id);
        rlog_addr.push_back(addr);
        rlog_beats.push_back(int'(len) + 1);
      end
      foreach (ar_watch_lo[i])
        if ({1'b0, addr} >= ar_watch_lo[i] && {1'b0, addr} < ar_watch_hi[i]) begin
          ar_watch_hits[i]++;
          ar_watch_out[i]++;
          ar_watch_lines_out[i] += int'(len) + 1;
          if (ar_watch_lines_out[i] > ar_watch_lines_peak[i]) ar_watch_lines_peak[i] = ar_watch_lines_out[i];
        end
    endfunction

    function void count_read_beat(input logic [ADDR_W-1:0] burst_addr, input bit last);
      foreach (ar_watch_lo[i])
        if ({1'b0, burst_addr} >= ar_watch_lo[i] && {1'b0, burst_addr} < ar_watch_hi[i]) begin
          ar_watch_beats[i]++;
          ar_watch_lines_out[i]--;
          if (last) ar_watch_out[i]--;
        end
    endfunction

    function int log_write(input logic [5:0] id, input logic [ADDR_W-1:0] addr, input int unsigned beats,
                           input longint unsigned aw_cycle, input logic [1:0] resp);
      if (!write_log) return -1;
      wlog_resp.push_back(resp);
      wlog_id.push_back(id);
      wlog_addr.push_back(addr);
      wlog_beats.push_back(beats);
      wlog_aw_cycle.push_back(aw_cycle);
      wlog_done_cycle.push_back(cycle);
      wlog_b_cycle.push_back(0);
      wlog_strb_first.push_back(wlog_strb.size() - beats);
      return wlog_id.size() - 1;
    endfunction

    function void add_read_error(input logic [ADDR_W-1:0] base, input logic [ADDR_W:0] size,
                                           input logic [1:0] resp);
      add_read_error_domain(base, size, resp, -1);
    endfunction

    // Fails only reads whose ID carries the domain, every read when the domain is -1
    function void add_read_error_domain(input logic [ADDR_W-1:0] base, input logic [ADDR_W:0] size,
                                        input logic [1:0] resp, input int domain);
      rerr_base.push_back(base);
      rerr_size.push_back(size);
      rerr_resp.push_back(resp);
      rerr_domain.push_back(domain);
    endfunction

    function void add_write_error(input logic [ADDR_W-1:0] base, input logic [ADDR_W:0] size,
                                            input logic [1:0] resp);
      werr_base.push_back(base);
      werr_size.push_back(size);
      werr_resp.push_back(resp);
    endfunction

    function void add_beat_error(input logic [ADDR_W-1:0] burst_addr, input int unsigned beat,
                                           input logic [1:0] resp);
      berr_addr.push_back(burst_addr);
      berr_beat.push_back(beat);
      berr_resp.push_back(resp);
    endfunction

    function void clear_errors();
      rerr_base.delete();
      rerr_size.delete();
      rerr_resp.delete();
      rerr_domain.delete();
      werr_base.delete();
      werr_size.delete();
      werr_resp.delete();
      berr_addr.delete();
      berr_beat.delete();
      berr_resp.delete();
      once_line.delete();
      once_domain.delete();
      once_left.delete();
      once_resp.delete();
    endfunction

    function void set_window(input int d, input int w, input logic [ADDR_W-1:0] base,
                                       input logic [ADDR_W-1:0] size);
      win_lo[d][w] = {1'b0, base};
      win_hi[d][w] = {1'b0, base} + {1'b0, size};
    endfunction

    function void set_extent(input int d, input int s, input logic [ADDR_W:0] lo,
                                       input logic [ADDR_W:0] hi, input bit writable = 1'b0);
      ext_lo[d][s] = lo;
      ext_hi[d][s] = hi;
      ext_writable[d][s] = writable;
    endfunction

    function void set_queue_domain(input int q, input int d);
      queue_domain[q] = d[DOMAIN_W-1:0];
    endfunction

    // Whole burst inside one window or slot extent of the domain. Writes may go only to
    // windows and to the extents of UPDATE slots.
    function bit in_domain(input logic [DOMAIN_W-1:0] d, input logic [ADDR_W-1:0] addr,
                                     input int unsigned bytes, input bit write = 1'b0);
      logic [ADDR_W:0] lo;
      logic [ADDR_W:0] hi;
      lo = {1'b0, addr};
      hi = lo + bytes;
      for (int w = 0; w < WINDOWS_PER_DOMAIN; w++)
        if (win_hi[d][w] > win_lo[d][w] && lo >= win_lo[d][w] && hi <= win_hi[d][w]) return 1'b1;
      for (int s = 0; s < SLOTS_PER_DOMAIN; s++)
        if (ext_hi[d][s] > ext_lo[d][s] && lo >= ext_lo[d][s] && hi <= ext_hi[d][s] && (!write || ext_writable[d][s]))
          return 1'b1;
      return 1'b0;
    endfunction

    function bit line_hits(input logic [ADDR_W-1:0] line_addr, input logic [ADDR_W-1:0] base,
                                     input logic [ADDR_W:0] size);
      return ({1'b0, line_addr} + LINE_BYTES > {1'b0, base}) && ({1'b0, line_addr} < {1'b0, base} + size);
    endfunction

    function logic [1:0] worse(input logic [1:0] a, input logic [1:0] b);
      if (a == AXI_RESP_DECERR || b == AXI_RESP_DECERR) return AXI_RESP_DECERR;
      if (a == AXI_RESP_SLVERR || b == AXI_RESP_SLVERR) return AXI_RESP_SLVERR;
      return AXI_RESP_OKAY;
    endfunction

    function logic [1:0] read_resp(input logic [ADDR_W-1:0] burst_addr, input int unsigned beat,
                                   input logic [DOMAIN_W-1:0] domain);
      logic [1:0] resp;
      logic [ADDR_W-1:0] line_addr;
      resp = AXI_RESP_OKAY;
      line_addr = burst_addr + ADDR_W'(beat) * LINE_BYTES;
      foreach (rerr_base[i])
        if ((rerr_domain[i] < 0 || rerr_domain[i] == int'(domain)) && line_hits(line_addr, rerr_base[i], rerr_size[i]))
          resp = worse(resp, rerr_resp[i]);
      foreach (berr_addr[i]) if (berr_addr[i] == burst_addr && berr_beat[i] == beat) resp = worse(resp, berr_resp[i]);
      return resp;
    endfunction

    // Errors for the next reads of one line by one domain only, taken as the AR is accepted
    logic [ADDR_W-1:0] once_line [$];
    int unsigned       once_domain [$];
    int unsigned       once_left [$];
    logic [1:0]        once_resp [$];

    function void add_read_error_once(input logic [ADDR_W-1:0] line_addr, input int unsigned d,
                                      input int unsigned count, input logic [1:0] resp);
      once_line.push_back(line_addr & ~ADDR_W'(LINE_BYTES - 1));
      once_domain.push_back(d);
      once_left.push_back(count);
      once_resp.push_back(resp);
    endfunction

    // Beat of a new burst that answers with an error, or -1
    function int take_read_error_once(input logic [AXI_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                                      input int unsigned beats, output logic [1:0] resp);
      resp = AXI_RESP_OKAY;
      foreach (once_line[i]) begin
        if (once_left[i] == 0 || once_domain[i] != int'(id[AXI_ID_W-1:AXI_SUB_W])) continue;
        for (int unsigned k = 0; k < beats; k++) begin
          if (addr + ADDR_W'(k) * LINE_BYTES == once_line[i]) begin
            once_left[i]--;
            resp = once_resp[i];
            return int'(k);
          end
        end
      end
      return -1;
    endfunction

    function logic [1:0] write_beat_resp(input logic [ADDR_W-1:0] line_addr);
      logic [1:0] resp;
      resp = AXI_RESP_OKAY;
      foreach (werr_base[i]) if (line_hits(line_addr, werr_base[i], werr_size[i])) resp = worse(resp, werr_resp[i]);
      return resp;
    endfunction

    function int unsigned write_latency(input logic [ADDR_W-1:0] addr);
      foreach (wlat_base[i])
        if ({1'b0, addr} >= {1'b0, wlat_base[i]} && {1'b0, addr} < {1'b0, wlat_base[i]} + wlat_size[i])
          return urange(wlat_lo[i], wlat_hi[i]);
      return backpressure ? urange(1, b_delay_max) : 1;
    endfunction

    function int unsigned read_latency(input logic [ADDR_W-1:0] addr);
      foreach (lat_base[i])
        if ({1'b0, addr} >= {1'b0, lat_base[i]} && {1'b0, addr} < {1'b0, lat_base[i]} + lat_size[i])
          return urange(lat_lo[i], lat_hi[i]);
      return urange(lat_min, lat_max);
    endfunction

    // Address channel rules shared by reads and writes
    function void check_addr(input string ch, input logic [AXI_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                                       input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst,
                                       input logic lock, input logic [3:0] cache, input logic [2:0] prot,
                                       input logic [DOMAIN_W-1:0] domain);
      int unsigned bytes;
      bytes = (int'(len) + 1) * LINE_BYTES;
      if (size != AXI_SIZE_64B || burst != AXI_BURST_INCR)
        $fatal(1, "axi_mem: %s id %0d addr %h size %0d burst %0d", ch, id, addr, size, burst);
      if (addr[LINE_OFS_W-1:0] != '0)
        $fatal(1, "axi_mem: %s id %0d addr %h not line aligned", ch, id, addr);
      if (int'(addr[PAGE_OFS_W-1:0]) + bytes > PAGE_BYTES)
        $fatal(1, "axi_mem: %s id %0d addr %h len %0d crosses 4 KB", ch, id, addr, len);
      if (lock != 1'b0 || cache != AXI_CACHE_DEFAULT || prot != AXI_PROT_DEFAULT)
        $fatal(1, "axi_mem: %s id %0d lock %0d cache %h prot %h", ch, id, lock, cache, prot);
      if (!in_domain(domain, addr, bytes, ch == "write"))
        $fatal(1, "axi_mem: %s id %0d addr %h len %0d outside every window and slot of domain %0d",
               ch, id, addr, len, domain);
    endfunction
  endclass

  // Register setup, job building, end-of-test checks and the tests
  class emp_tb_env;
    virtual emp_tb_if vif;
    emp_mem_store mem;

    function new(virtual emp_tb_if vif_in, emp_mem_store mem_in);
      vif = vif_in;
      mem = mem_in;
    endfunction

    // Testbench state

    typedef struct {
      bit          valid;
      logic [47:0] base;
      int unsigned rows;
      int unsigned stride;
      int unsigned dim;
      int unsigned fmt;
      bit          update;
      bit          state;
    } slot_t;

    typedef struct {
      int unsigned q;
      int unsigned slot;
      int unsigned mode;
      bit          idx64;
      bit          off64;
      bit          out_bf16;
      int unsigned num_bags;
      int unsigned num_indices;
      logic [63:0] index_addr;
      logic [63:0] offset_addr;
      logic [63:0] weight_addr;
      logic [63:0] out_addr;
      logic [63:0] cookie;
      logic [31:0] ctrl_extra;
      logic [31:0] rsvd0;
      logic [63:0] rsvd1;
    } desc_t;

    bit [31:0]   shadow [int unsigned];
    logic [31:0] inval_requested;
    slot_t       slots [NUM_DOMAINS][SLOTS_PER_DOMAIN];
    logic [47:0] alloc_ptr [NUM_DOMAINS];
    logic [47:0] alloc1_ptr [NUM_DOMAINS];
    bit          domain_set [NUM_DOMAINS];

    bit          q_used [NUM_QUEUES];
    int unsigned q_domain [NUM_QUEUES];
    int unsigned q_log2 [NUM_QUEUES];
    logic [47:0] q_ring [NUM_QUEUES];
    logic [47:0] q_cpl [NUM_QUEUES];
    int unsigned q_tail [NUM_QUEUES];
    int unsigned q_posted [NUM_QUEUES];
    int unsigned job_serial = 0;

    logic [47:0] check_base [$];
    int unsigned check_size [$];

    string test_name;
    int    apb_waits;

    // The entry quota registers are compared only in the update tests, which program them
    bit    update_test;

    // Small helpers

    function int unsigned urand(input int unsigned n);
      return (n == 0) ? 0 : ($urandom % n);
    endfunction

    function int unsigned urange(input int unsigned lo, input int unsigned hi);
      return lo + urand(hi - lo + 1);
    endfunction

    function logic [63:0] urand64();
      return {$urandom, $urandom};
    endfunction

    function logic [15:0] dreg(input int d, input int ofs);
      return DOMAIN_BASE + 16'(d) * DOMAIN_STRIDE + 16'(ofs);
    endfunction

    function logic [15:0] wreg(input int d, input int w, input int ofs);
      return dreg(d, DREG_WIN_BASE + w * DREG_WIN_STRIDE + ofs);
    endfunction

    function logic [15:0] sreg(input int d, input int s, input int ofs);
      return dreg(d, DREG_SLOT_BASE + s * DREG_SLOT_STRIDE + ofs);
    endfunction

    function logic [15:0] qreg(input int q, input int ofs);
      return QUEUE_BASE + 16'(q) * QUEUE_STRIDE + 16'(ofs);
    endfunction

    function int unsigned row_bytes(input int unsigned fmt, input int unsigned dim);
      case (fmt)
        FMT_FP32: return 4 * dim;
        FMT_INT8: return dim + 8;
        default:  return 2 * dim;
      endcase
    endfunction

    function bit [31:0] sh(input int unsigned addr);
      return shadow.exists(addr) ? shadow[addr] : 32'd0;
    endfunction

    // Random element values
    function logic [31:0] rand_fp32(input bit specials);
      int unsigned r;
      logic s;
      r = urand(1000);
      s = $urandom & 1;
      if (specials && r < 5) return {s, 8'hFF, 23'(urand(2) * $urandom)};
      if (r < 20) return {s, 31'd0};
      if (r < 40) return {s, 8'd0, 23'($urandom)};
      return {s, 8'(urange(110, 140)), 23'($urandom)};
    endfunction

    function logic [15:0] rand_fp16(input bit specials);
      int unsigned r;
      logic s;
      r = urand(1000);
      s = $urandom & 1;
      if (specials && r < 5) return {s, 5'h1F, 10'(urand(2) * $urandom)};
      if (r < 20) return {s, 15'd0};
      if (r < 40) return {s, 5'd0, 10'($urandom)};
      return {s, 5'(urange(8, 22)), 10'($urandom)};
    endfunction

    function logic [15:0] rand_bf16(input bit specials);
      int unsigned r;
      logic s;
      r = urand(1000);
      s = $urandom & 1;
      if (specials && r < 5) return {s, 8'hFF, 7'(urand(2) * $urandom)};
      if (r < 20) return {s, 15'd0};
      if (r < 40) return {s, 8'd0, 7'($urandom)};
      return {s, 8'(urange(112, 140)), 7'($urandom)};
    endfunction

    function void push32(ref byte unsigned data[$], input logic [31:0] v);
      for (int k = 0; k < 4; k++) data.push_back(v[8*k+:8]);
    endfunction

    function void push64(ref byte unsigned data[$], input logic [63:0] v);
      for (int k = 0; k < 8; k++) data.push_back(v[8*k+:8]);
    endfunction

    function void rand_row(ref byte unsigned data[$], input int unsigned fmt, input int unsigned dim,
                                     input bit specials);
      logic [15:0] h;
      for (int e = 0; e < int'(dim); e++) begin
        case (fmt)
          FMT_FP32: push32(data, rand_fp32(specials));
          FMT_FP16: begin
            h = rand_fp16(specials);
            data.push_back(h[7:0]);
            data.push_back(h[15:8]);
          end
          FMT_BF16: begin
            h = rand_bf16(specials);
            data.push_back(h[7:0]);
            data.push_back(h[15:8]);
          end
          default: data.push_back(8'($urandom));
        endcase
      end
      if (fmt == FMT_INT8) begin
        push32(data, {1'b0, 8'(urange(115, 125)), 23'($urandom)});
        push32(data, {1'($urandom), 8'(urange(110, 125)), 23'($urandom)});
      end
    endfunction

    // One FP32, FP16 or BF16 element as stored, the low half for the 16-bit formats
    function void push_element(ref byte unsigned data[$], input int unsigned fmt, input logic [31:0] value);
      if (fmt == FMT_FP32) push32(data, value);
      else begin
        data.push_back(value[7:0]);
        data.push_back(value[15:8]);
      end
    endfunction

    // A row of one value in every element
    function void const_row(ref byte unsigned data[$], input int unsigned fmt, input int unsigned dim,
                                      input logic [31:0] fp32, input logic [15:0] half);
      for (int e = 0; e < int'(dim); e++)
        push_element(data, fmt, fmt == FMT_FP32 ? fp32 : {16'd0, half});
    endfunction

    // Memory: every write goes to the AXI memory and to the model

    function void mem_w64(input logic [47:0] addr, input logic [63:0] data);
      mem.write64(addr, data);
      emp_model_mem_write(64'(addr), data);
    endfunction

    function void mem_write_bytes(input logic [47:0] addr, ref byte unsigned data[$]);
      int unsigned i;
      logic [47:0] a;
      logic [63:0] word;
      i = 0;
      while (i < data.size()) begin
        a = addr + 48'(i);
        word = mem.read64({a[47:3], 3'd0});
        for (int k = int'(a[2:0]); k < 8 && i < data.size(); k++) begin
          word[8*k+:8] = data[i];
          i++;
        end
        mem_w64({a[47:3], 3'd0}, word);
      end
    endfunction

    function void mem_fill_random(input logic [47:0] addr, input int unsigned bytes);
      byte unsigned data[$];
      for (int unsigned i = 0; i < bytes; i++) data.push_back(8'($urandom));
      mem_write_bytes(addr, data);
    endfunction

    // Error regions in the AXI memory and the model together
    function void inject_read_error(input logic [47:0] base, input int unsigned bytes, input logic [1:0] resp,
                                    input int domain = -1);
      mem.add_read_error_domain(base, 49'(bytes), resp, domain);
      if (domain < 0) emp_model_set_read_error(64'(base), 64'(bytes), 32'(resp));
      else emp_model_set_read_error_domain(64'(base), 64'(bytes), 32'(resp), domain);
    endfunction

    function void inject_write_error(input logic [47:0] base, input int unsigned bytes, input logic [1:0] resp);
      mem.add_write_error(base, 49'(bytes), resp);
      emp_model_set_write_error(64'(base), 64'(bytes), 32'(resp));
    endfunction

    // Removes every error region from both
    function void clear_injected_errors();
      mem.clear_errors();
      emp_model_set_read_error(64'd0, 64'h1_0000_0000_0000, 32'd0);
      emp_model_set_write_error(64'd0, 64'h1_0000_0000_0000, 32'd0);
    endfunction

    function void watch_region(input logic [47:0] base, input int unsigned bytes);
      check_base.push_back(base);
      check_size.push_back(bytes);
    endfunction

    // Copies the whole memory image into the model after the model was reset
    function void model_sync_memory();
      logic [41:0] key;
      logic [47:0] a;
      if (mem.first_line(key) != 0) begin
        do begin
          for (int k = 0; k < 8; k++) begin
            a = {key, 6'd0} + 48'(8 * k);
            emp_model_mem_write(64'(a), mem.read64(a));
          end
        end while (mem.next_line(key) != 0);
      end
    endfunction

    function logic [47:0] alloc(input int d, input int unsigned bytes, input int unsigned align,
                                          input bit scatter);
      logic [47:0] p;
      p = (alloc_ptr[d] + 48'd63) & ~48'd63;
      if (scatter) begin
        p = p + 48'(64 * urand(3));
        if (align < 64) p = p + 48'(align * urand(64 / align));
      end
      alloc_ptr[d] = p + 48'(bytes);
      if (alloc_ptr[d] > WIN0_BASE + 48'(d) * WIN0_SIZE + WIN0_SIZE) $fatal(1, "tb: window 0 of domain %0d full", d);
      return p;
    endfunction

    // APB driver

    task apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                            output logic slverr, input bit release_reset = 1'b0);
      int waits;
      @(negedge vif.clk);
      if (release_reset) vif.rst_n = 1'b1;
      vif.apb_psel = 1'b1;
      vif.apb_penable = 1'b0;
      vif.apb_pwrite = write;
      vif.apb_paddr = addr;
      vif.apb_pwdata = wdata;
      vif.apb_pstrb = write ? strb : 4'd0;
      vif.apb_pprot = prot;
      @(negedge vif.clk);
      vif.apb_penable = 1'b1;
      waits = 0;
      do begin
        @(posedge vif.clk);
        waits++;
        if (waits > 200) $fatal(1, "apb: no PREADY for access to %h", addr);
      end while (vif.apb_pready !== 1'b1);
      rdata = vif.apb_prdata;
      slverr = vif.apb_pslverr;
      apb_waits = waits - 1;
      @(negedge vif.clk);
      vif.apb_psel = 1'b0;
      vif.apb_penable = 1'b0;
      if (!slverr) track_cache_inval(write, addr, wdata, strb, rdata);
    endtask

    // CACHE_INVAL may show a slot only from its request until it first reads back clear. A
    // request is a 1 written to its bit or any accepted write to one of the slot's registers.
    function void track_cache_inval(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                    input logic [3:0] strb, input logic [31:0] rdata);
      int unsigned offset;
      int unsigned domain;
      if (addr == REG_CACHE_INVAL) begin
        if (write) begin
          inval_requested |= wdata & strobe_mask(strb);
        end else begin
          if ((rdata & ~inval_requested) != 0)
            $fatal(1, "tb: CACHE_INVAL reads %h, but only %h were requested", rdata, inval_requested);
          inval_requested &= rdata;
        end
      end else if (write && addr >= DOMAIN_BASE && addr < DOMAIN_BASE + NUM_DOMAINS * DOMAIN_STRIDE) begin
        domain = (int'(addr) - int'(DOMAIN_BASE)) / int'(DOMAIN_STRIDE);
        offset = (int'(addr) - int'(DOMAIN_BASE)) % int'(DOMAIN_STRIDE);
        if (offset >= DREG_SLOT_BASE && offset < DREG_SLOT_BASE + SLOTS_PER_DOMAIN * DREG_SLOT_STRIDE &&
            (offset - DREG_SLOT_BASE) % DREG_SLOT_STRIDE <= SREG_CFG)
          inval_requested[SLOTS_PER_DOMAIN * domain + (offset - DREG_SLOT_BASE) / DREG_SLOT_STRIDE] = 1'b1;
      end
    endfunction

    task apb_read(input logic [15:0] addr, output logic [31:0] data);
      logic err;
      apb_xfer(1'b0, addr, 32'd0, 4'd0, USER, data, err);
      if (err !== 1'b0) $fatal(1, "apb: unprivileged read of %h refused", addr);
    endtask

    function logic [31:0] strobe_mask(input logic [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    // Mirrors the write into the model and the shadow, and checks PSLVERR
    task apb_write(input logic [15:0] addr, input logic [31:0] data, input logic [2:0] prot = PRIV,
                             input logic [3:0] strb = 4'hF, input bit check = 1'b1, input bit release_reset = 1'b0);
      logic [31:0] rdata;
      logic err;
      int expected;
      expected = emp_model_apb_write(32'(addr), data, 32'(strb), 32'(prot));
      apb_xfer(1'b1, addr, data, strb, prot, rdata, err, release_reset);
      if (check && err !== expected[0])
        $fatal(1, "apb: write %h = %h prot %0d PSLVERR %0d, model expects %0d", addr, data, prot, err, expected);
      if (err !== expected[0]) $display("tb: note, write %h PSLVERR %0d differs from the model", addr, err);
      if (!err) begin
        shadow[32'(addr)] = (sh(32'(addr)) & ~strobe_mask(strb)) | (data & strobe_mask(strb));
        update_permissions();
      end
    endtask

    // Domain extents for the memory model, from the accepted register writes
    function void update_permissions();
      logic [47:0] base;
      logic [47:0] size;
      logic [63:0] lo;
      logic [63:0] hi;
      bit [31:0] cfg;
      bit [31:0] high;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int w = 0; w < WINDOWS_PER_DOMAIN; w++) begin
          high = sh(wreg(d, w, WREG_BASE_HI));
          base = {high[15:0], sh(wreg(d, w, WREG_BASE_LO))};
          high = sh(wreg(d, w, WREG_SIZE_HI));
          size = {high[15:0], sh(wreg(d, w, WREG_SIZE_LO))};
          mem.set_window(d, w, base, size);
        end
        for (int s = 0; s < SLOTS_PER_DOMAIN; s++) begin
          cfg = sh(sreg(d, s, SREG_CFG));
          if (cfg[SLOT_CFG_VALID_BIT] && sh(sreg(d, s, SREG_ROWS)) != 0) begin
            high = sh(sreg(d, s, SREG_BASE_HI));
            lo = {16'd0, high[15:0], sh(sreg(d, s, SREG_BASE_LO))};
            high = sh(sreg(d, s, SREG_STRIDE));
            hi = lo + 64'(sh(sreg(d, s, SREG_ROWS)) - 1) * 64'(high[STRIDE_W-1:0]) +
                 64'(row_bytes(cfg[SLOT_CFG_FMT_LSB+:FMT_W], cfg[SLOT_CFG_DIM_LSB+:DIM_W])) +
                 64'(STATE_BYTES * cfg[SLOT_CFG_STATE_BIT]);
            hi = (hi + 64'd63) & ~64'd63;
            mem.set_extent(d, s, lo[48:0], hi[48:0], cfg[SLOT_CFG_UPDATE_BIT]);
          end else begin
            mem.set_extent(d, s, '0, '0);
          end
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        high = sh(qreg(q, QREG_CFG));
        mem.set_queue_domain(q, int'(high[QCFG_DOMAIN_LSB+:DOMAIN_W]));
      end
    endfunction

    // Reset

    function void tb_state_reset();
      shadow.delete();
      inval_requested = '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        domain_set[d] = 1'b0;
        alloc_ptr[d] = WIN0_BASE + 48'(d) * WIN0_SIZE;
        alloc1_ptr[d] = WIN1_BASE + 48'(d) * WIN1_SIZE + WIN1_SIZE / 2;
        for (int s = 0; s < SLOTS_PER_DOMAIN; s++) slots[d][s].valid = 1'b0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        q_used[q] = 1'b0;
        q_tail[q] = 0;
        q_posted[q] = 0;
      end
      update_permissions();
    endfunction

    task reset_block(input int cycles);
      vif.rst_n = 1'b0;
      emp_model_reset();
      tb_state_reset();
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (2) @(negedge vif.clk);
    endtask

    // Configuration

    task setup_domain(input int d, input int weight = 1);
      apb_write(wreg(d, 0, WREG_BASE_LO), 32'(WIN0_BASE + 48'(d) * WIN0_SIZE));
      apb_write(wreg(d, 0, WREG_BASE_HI), 32'((WIN0_BASE + 48'(d) * WIN0_SIZE) >> 32));
      apb_write(wreg(d, 0, WREG_SIZE_LO), 32'(WIN0_SIZE));
      apb_write(wreg(d, 0, WREG_SIZE_HI), 32'(WIN0_SIZE >> 32));
      apb_write(wreg(d, 1, WREG_BASE_LO), 32'(WIN1_BASE + 48'(d) * WIN1_SIZE));
      apb_write(wreg(d, 1, WREG_BASE_HI), 32'((WIN1_BASE + 48'(d) * WIN1_SIZE) >> 32));
      apb_write(wreg(d, 1, WREG_SIZE_LO), 32'(WIN1_SIZE));
      apb_write(wreg(d, 1, WREG_SIZE_HI), 32'(WIN1_SIZE >> 32));
      apb_write(dreg(d, DREG_WEIGHT), 32'(weight));
      domain_set[d] = 1'b1;
    endtask

    function logic [47:0] table_base(input int d, input int s);
      return TABLE_BASE + 48'(d) * TABLE_DOMAIN_SPAN + 48'(s) * TABLE_SLOT_SPAN;
    endfunction

    // Programs a slot and fills its rows with random values when asked
    task setup_slot(input int d, input int s, input int unsigned rows, input int unsigned stride,
                              input int unsigned dim, input int unsigned fmt, input bit fill = 1'b1,
                              input bit specials = 1'b0, input logic [47:0] base = '0, input bit cacheable = 1'b0,
                              input bit update = 1'b0, input bit state = 1'b0);
      byte unsigned data[$];
      if (base == '0) base = table_base(d, s);
      apb_write(sreg(d, s, SREG_BASE_LO), base[31:0]);
      apb_write(sreg(d, s, SREG_BASE_HI), 32'(base[47:32]));
      apb_write(sreg(d, s, SREG_ROWS), rows);
      apb_write(sreg(d, s, SREG_STRIDE), stride);
      apb_write(sreg(d, s, SREG_CFG), (32'd1 << SLOT_CFG_VALID_BIT) | (32'(cacheable) << SLOT_CFG_CACHE_BIT) |
                                       (32'(update) << SLOT_CFG_UPDATE_BIT) | (32'(state) << SLOT_CFG_STATE_BIT) |
                                       (32'(fmt) << SLOT_CFG_FMT_LSB) | (32'(dim) << SLOT_CFG_DIM_LSB));
      slots[d][s].valid = 1'b1;
      slots[d][s].base = base;
      slots[d][s].rows = rows;
      slots[d][s].stride = stride;
      slots[d][s].dim = dim;
      slots[d][s].fmt = fmt;
      slots[d][s].update = update;
      slots[d][s].state = state;
      if (fill) begin
        for (int unsigned r = 0; r < rows; r++) begin
          data.delete();
          rand_row(data, fmt, dim, specials);
          if (state) push32(data, rand_state(specials));
          mem_write_bytes(base + 48'(r) * 48'(stride), data);
        end
      end
    endtask

    // Adagrad state: zero now and then, otherwise a positive value, with edge values when asked
    function logic [31:0] rand_state(input bit specials);
      logic [31:0] edges [6] = '{32'h8000_0000, 32'h0000_0001, 32'h7F80_0000, 32'h7FC0_0000, 32'hBF80_0000,
                                 32'h7F7F_FFFF};
      int unsigned r;
      r = urand(100);
      if (specials && r < 10) return edges[urand(6)];
      if (r < 25) return 32'd0;
      return {1'b0, 8'(urange(100, 135)), 23'($urandom)};
    endfunction

    function logic [47:0] row_addr(input int d, input int s, input longint unsigned index);
      return slots[d][s].base + 48'(index) * 48'(slots[d][s].stride);
    endfunction

    task write_row(input int d, input int s, input longint unsigned index, ref byte unsigned data[$]);
      mem_write_bytes(row_addr(d, s, index), data);
    endtask

    task setup_queue(input int q, input int d, input int log2 = 4, input bit oob_fault = 1'b0,
                               input bit ring_in_window1 = 1'b0);
      int unsigned entries;
      entries = 1 << log2;
      q_domain[q] = d;
      q_log2[q] = log2;
      if (ring_in_window1) begin
        q_ring[q] = WIN1_BASE + 48'(d) * WIN1_SIZE + 48'(q) * 48'h1_0000;
        q_cpl[q] = q_ring[q] + 48'(64 * entries);
      end else begin
        q_ring[q] = alloc(d, 64 * entries, 64, 1'b0);
        q_cpl[q] = alloc(d, 16 * entries, 64, 1'b0);
      end
      mem_fill_random(q_cpl[q], 16 * entries);
      watch_region(q_cpl[q], 16 * entries);
      apb_write(qreg(q, QREG_RING_LO), q_ring[q][31:0]);
      apb_write(qreg(q, QREG_RING_HI), 32'(q_ring[q][47:32]));
      apb_write(qreg(q, QREG_CPL_LO), q_cpl[q][31:0]);
      apb_write(qreg(q, QREG_CPL_HI), 32'(q_cpl[q][47:32]));
      apb_write(qreg(q, QREG_CFG), (32'(oob_fault) << QCFG_OOB_FAULT_BIT) | (32'(d) << QCFG_DOMAIN_LSB) |
                                    (32'(log2) << QCFG_LOG2_LSB));
      apb_write(qreg(q, QREG_IRQ_ENABLE), 32'(urand(8)), USER);
      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      q_used[q] = 1'b1;
      q_tail[q] = 0;
    endtask

    // Jobs

    // Lays out the arrays and the output of one job and returns its descriptor.
    // Entries before offsets[0] (lead) hold values no bag consumes.
    task build_job(input int q, input int slot, input int mode, input bit idx64, input bit off64,
                             input bit out_bf16, input int unsigned lens[$], input longint rows[$],
                             output desc_t desc, input int unsigned lead = 0, input bit out_window1 = 1'b0);
      byte unsigned data[$];
      int d;
      int unsigned total;
      int unsigned isize;
      int unsigned osize;
      int unsigned out_bytes;
      int unsigned pos;
      longint value;
      logic [47:0] base;
      d = q_domain[q];
      total = 0;
      foreach (lens[b]) total += lens[b];
      if (rows.size() != total) $fatal(1, "tb: job with %0d rows for %0d positions", rows.size(), total);
      isize = idx64 ? 8 : 4;
      osize = off64 ? 8 : 4;

      desc.q = q;
      desc.slot = slot;
      desc.mode = mode;
      desc.idx64 = idx64;
      desc.off64 = off64;
      desc.out_bf16 = out_bf16;
      desc.num_bags = lens.size();
      desc.num_indices = lead + total;
      desc.ctrl_extra = '0;
      desc.rsvd0 = '0;
      desc.rsvd1 = '0;
      job_serial++;
      desc.cookie = {8'hC0, 8'(q), 16'(job_serial), $urandom};

      if (mem.trace) begin
        $write("tb: job for queue %0d slot %0d bag lengths", q, slot);
        foreach (lens[b]) $write(" %0d", lens[b]);
        $write(", rows");
        foreach (rows[i]) $write(" %0d", rows[i]);
        $display("");
      end

      // Indices
      data.delete();
      for (int unsigned i = 0; i < lead + total; i++) begin
        value = (i < lead) ? longint'(urand64()) : rows[i - lead];
        if (idx64) push64(data, 64'(value));
        else push32(data, 32'(value));
      end
      base = alloc(d, data.size() + 1, isize, 1'b1);
      mem_write_bytes(base, data);
      desc.index_addr = 64'(base);

      // Offsets
      data.delete();
      pos = lead;
      for (int b = 0; b <= lens.size(); b++) begin
        if (off64) push64(data, 64'(pos));
        else push32(data, 32'(pos));
        if (b < lens.size()) pos += lens[b];
      end
      base = alloc(d, data.size(), osize, 1'b1);
      mem_write_bytes(base, data);
      desc.offset_addr = 64'(base);

      // Weights
      if (mode == MODE_WSUM) begin
        data.delete();
        for (int unsigned i = 0; i < lead + total; i++) push32(data, rand_fp32(1'b0));
        base = alloc(d, data.size() + 1, 4, 1'b1);
        mem_write_bytes(base, data);
        desc.weight_addr = 64'(base);
      end else begin
        desc.weight_addr = urand64();
      end

      // Output, with guard bytes on both sides
      out_bytes = lens.size() * slots[d][slot].dim * (out_bf16 ? 2 : 4);
      if (out_window1) begin
        base = ((alloc1_ptr[d] + 48'd63) & ~48'd63) + 48'(16 * urand(4)) + GUARD_BYTES;
        alloc1_ptr[d] = base + 48'(out_bytes + GUARD_BYTES);
        if (alloc1_ptr[d] > WIN1_BASE + 48'(d) * WIN1_SIZE + WIN1_SIZE) $fatal(1, "tb: window 1 of domain %0d full", d);
      end else begin
        base = alloc(d, out_bytes + 2 * GUARD_BYTES, 16, 1'b1) + GUARD_BYTES;
      end
      mem_fill_random(base - GUARD_BYTES, out_bytes + 2 * GUARD_BYTES);
      watch_region(base - GUARD_BYTES, out_bytes + 2 * GUARD_BYTES);
      desc.out_addr = 64'(base);
    endtask

    // Random job on one slot: bag lengths up to max_len, indices in range
    task random_job(input int q, input int slot, output desc_t desc, input int unsigned max_bags = 6,
                              input int unsigned max_len = 10, input int unsigned oob_pct = 0);
      int unsigned lens[$];
      longint rows[$];
      int d;
      int unsigned n;
      d = q_domain[q];
      n = urange(1, max_bags);
      for (int unsigned b = 0; b < n; b++) begin
        lens.push_back(urand(5) == 0 ? urand(2) : urange(0, max_len));
        for (int unsigned i = 0; i < lens[b]; i++) begin
          if (urand(100) < oob_pct) rows.push_back(longint'(slots[d][slot].rows) + urand(3));
          else rows.push_back(urand(slots[d][slot].rows));
        end
      end
      build_job(q, slot, urand(4), urand(2), urand(2), urand(2), lens, rows, desc, urand(3) == 0 ? urange(1, 5) : 0,
                urand(8) == 0);
    endtask

    function void desc_bytes(input desc_t desc, ref byte unsigned data[$]);
      logic [31:0] ctrl;
      ctrl = (32'(desc.slot) << DESC_CTRL_SLOT_LSB) | (32'(desc.mode) << DESC_CTRL_MODE_LSB) |
             (32'(desc.idx64) << DESC_CTRL_IDX64_BIT) | (32'(desc.off64) << DESC_CTRL_OFF64_BIT) |
             (32'(desc.out_bf16) << DESC_CTRL_OUTBF_BIT) | desc.ctrl_extra;
      data.delete();
      push32(data, ctrl);
      push32(data, desc.num_bags);
      push32(data, desc.num_indices);
      push32(data, desc.rsvd0);
      push64(data, desc.index_addr);
      push64(data, desc.offset_addr);
      push64(data, desc.weight_addr);
      push64(data, desc.out_addr);
      push64(data, desc.cookie);
      push64(data, desc.rsvd1);
    endfunction

    task read_reg(input logic [15:0] addr, output logic [31:0] data);
      apb_read(addr, data);
    endtask

    task ring_doorbell(input int q);
      apb_write(qreg(q, QREG_TAIL), q_tail[q], USER);
    endtask

    // Writes the descriptor into the next ring slot, waiting for room first
    task post_job(input desc_t desc, input bit doorbell = 1'b1);
      byte unsigned data[$];
      logic [31:0] done;
      int q;
      int waits;
      q = desc.q;
      read_reg(qreg(q, QREG_CPL_COUNT), done);
      waits = 0;
      while (q_posted[q] - done >= (1 << q_log2[q]) - 1) begin
        if (waits == 0) ring_doorbell(q);
        repeat (20) @(posedge vif.clk);
        read_reg(qreg(q, QREG_CPL_COUNT), done);
        waits++;
        if (waits > IDLE_TIMEOUT / 20) $fatal(1, "tb: queue %0d ring stays full", q);
      end
      desc_bytes(desc, data);
      if (mem.trace)
        $display("tb: queue %0d slot %0d job bags %0d indices %0d index %h offsets %h weights %h out %h mode %0d",
                 q, q_tail[q], desc.num_bags, desc.num_indices, desc.index_addr, desc.offset_addr,
                 desc.weight_addr, desc.out_addr, desc.mode);
      mem_write_bytes(q_ring[q] + 48'(64 * q_tail[q]), data);
      q_tail[q] = (q_tail[q] + 1) & ((1 << q_log2[q]) - 1);
      q_posted[q]++;
      if (doorbell) ring_doorbell(q);
    endtask

    // End-of-test checks

    task wait_idle();
      logic [31:0] status;
      logic [31:0] count;
      int unsigned expected;
      int waits;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!q_used[q]) continue;
        expected = emp_model_apb_read(32'(qreg(q, QREG_CPL_COUNT)));
        waits = 0;
        forever begin
          read_reg(qreg(q, QREG_STATUS), status);
          read_reg(qreg(q, QREG_CPL_COUNT), count);
          if (!status[QSTATUS_BUSY_BIT] && count == expected) break;
          repeat (50) @(posedge vif.clk);
          waits += 50;
          if (waits > IDLE_TIMEOUT)
            $fatal(1, "tb: queue %0d not idle: STATUS %h CPL_COUNT %0d, model %0d", q, status, count, expected);
        end
      end
    endtask

    task compare_reg(input logic [15:0] addr, input string name);
      logic [31:0] value;
      logic [31:0] expected;
      read_reg(addr, value);
      expected = emp_model_apb_read(32'(addr));
      if (value !== expected) $fatal(1, "tb: %s (%h) reads %h, model %h", name, addr, value, expected);
    endtask

    // Pending invalidations are not predicted, but an idle block must finish them
    task wait_cache_inval();
      logic [31:0] pending;
      int waits;
      waits = 0;
      forever begin
        read_reg(REG_CACHE_INVAL, pending);
        if (pending == 0) break;
        wait_cycles(50);
        waits += 50;
        if (waits > 20000) $fatal(1, "tb: CACHE_INVAL still reads %h on an idle block", pending);
      end
    endtask

    task check_registers();
      logic [31:0] pending;
      wait_cache_inval();
      compare_reg(REG_ID, "ID");
      compare_reg(REG_IRQ_PENDING, "IRQ_PENDING");
      compare_reg(REG_LOG_STATUS, "LOG_STATUS");
      read_reg(REG_IRQ_PENDING, pending);
      if (vif.irq !== pending[15:0]) $fatal(1, "tb: irq %h differs from IRQ_PENDING %h", vif.irq, pending);
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!domain_set[d]) continue;
        compare_reg(dreg(d, DREG_WEIGHT), $sformatf("domain %0d WEIGHT", d));
        compare_reg(dreg(d, DREG_TAG_RSV), $sformatf("domain %0d TAG_RSV", d));
        compare_reg(dreg(d, DREG_TAG_MAX), $sformatf("domain %0d TAG_MAX", d));
        compare_reg(dreg(d, DREG_LINE_RSV), $sformatf("domain %0d LINE_RSV", d));
        compare_reg(dreg(d, DREG_LINE_MAX), $sformatf("domain %0d LINE_MAX", d));
        compare_reg(dreg(d, DREG_WAY_MASK), $sformatf("domain %0d WAY_MASK", d));
        if (update_test) begin
          compare_reg(dreg(d, DREG_ENT_RSV), $sformatf("domain %0d ENT_RSV", d));
          compare_reg(dreg(d, DREG_ENT_MAX), $sformatf("domain %0d ENT_MAX", d));
        end
        for (int w = 0; w < WINDOWS_PER_DOMAIN; w++)
          for (int r = 0; r < 4; r++) compare_reg(wreg(d, w, 4 * r), $sformatf("domain %0d window %0d reg %0d", d, w, r));
        for (int s = 0; s < SLOTS_PER_DOMAIN; s++)
          for (int r = 0; r < 5; r++) compare_reg(sreg(d, s, 4 * r), $sformatf("domain %0d slot %0d reg %0d", d, s, r));
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (!q_used[q]) continue;
        compare_reg(qreg(q, QREG_RING_LO), $sformatf("queue %0d RING_LO", q));
        compare_reg(qreg(q, QREG_RING_HI), $sformatf("queue %0d RING_HI", q));
        compare_reg(qreg(q, QREG_CPL_LO), $sformatf("queue %0d CPL_LO", q));
        compare_reg(qreg(q, QREG_CPL_HI), $sformatf("queue %0d CPL_HI", q));
        compare_reg(qreg(q, QREG_CFG), $sformatf("queue %0d CFG", q));
        compare_reg(qreg(q, QREG_CTRL), $sformatf("queue %0d CTRL", q));
        compare_reg(qreg(q, QREG_STATUS), $sformatf("queue %0d STATUS", q));
        compare_reg(qreg(q, QREG_HEAD), $sformatf("queue %0d HEAD", q));
        compare_reg(qreg(q, QREG_TAIL), $sformatf("queue %0d TAIL", q));
        compare_reg(qreg(q, QREG_CPL_COUNT), $sformatf("queue %0d CPL_COUNT", q));
        compare_reg(qreg(q, QREG_IRQ_STATUS), $sformatf("queue %0d IRQ_STATUS", q));
        compare_reg(qreg(q, QREG_IRQ_ENABLE), $sformatf("queue %0d IRQ_ENABLE", q));
      end
    endtask

    // Entries match per queue in order; the order between queues is free
    task check_log();
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      int count;
      int model_count;
      int unsigned m_info [$];
      longint unsigned m_cookie [$];
      longint unsigned m_detail [$];
      int unsigned d_info [$];
      longint unsigned d_cookie [$];
      longint unsigned d_detail [$];
      int unsigned mi;
      longint unsigned mc;
      longint unsigned md;
      int j;
      read_reg(REG_LOG_STATUS, status);
      count = int'(status[4:0]);
      model_count = emp_model_log_count();
      if (count != model_count) $fatal(1, "tb: log holds %0d entries, model %0d", count, model_count);
      for (int i = 0; i < model_count; i++) begin
        emp_model_log_get(i, mi, mc, md);
        m_info.push_back(mi);
        m_cookie.push_back(mc);
        m_detail.push_back(md);
      end
      for (int i = 0; i < count; i++) begin
        read_reg(REG_LOG_INFO, info);
        d_info.push_back(info);
        read_reg(REG_LOG_COOKIE_LO, lo);
        read_reg(REG_LOG_COOKIE_HI, hi);
        d_cookie.push_back({hi, lo});
        read_reg(REG_LOG_DETAIL_LO, lo);
        read_reg(REG_LOG_DETAIL_HI, hi);
        d_detail.push_back({hi, lo});
        apb_write(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        j = 0;
        for (int i = 0; i < count; i++) begin
          if (d_info[i][11:8] != q[3:0]) continue;
          while (j < model_count && m_info[j][11:8] != q[3:0]) j++;
          if (j >= model_count) $fatal(1, "tb: log entry %0d of queue %0d (code %h) not in the model", i, q, d_info[i][7:0]);
          if (d_info[i] != m_info[j] || d_cookie[i] != m_cookie[j] || d_detail[i] != m_detail[j])
            $fatal(1, "tb: log entry of queue %0d: info %h cookie %h detail %h, model info %h cookie %h detail %h",
                   q, d_info[i], d_cookie[i], d_detail[i], m_info[j], m_cookie[j], m_detail[j]);
          j++;
        end
      end
      read_reg(REG_LOG_STATUS, status);
      if (status[4:0] != 0) $fatal(1, "tb: log not empty after popping every entry");
      compare_reg(REG_LOG_STATUS, "LOG_STATUS after pops");
    endtask

    task compare_word(input logic [47:0] a, inout int errors);
      logic [63:0] seen;
      logic [63:0] expected;
      seen = mem.read64(a);
      expected = emp_model_mem_read(64'(a));
      if (seen !== expected) begin
        errors++;
        if (errors <= mem.print_limit) $display("tb: memory %h holds %h, model %h", a, seen, expected);
      end
    endtask

    task check_memory();
      logic [41:0] key;
      int errors;
      errors = 0;
      if (mem.first_line(key) != 0) begin
        do begin
          for (int k = 0; k < 8; k++) compare_word({key, 6'd0} + 48'(8 * k), errors);
        end while (mem.next_line(key) != 0);
      end
      foreach (check_base[i])
        for (logic [47:0] a = check_base[i] & ~48'd7; a < check_base[i] + 48'(check_size[i]); a += 8) compare_word(a, errors);
      if (errors != 0) $fatal(1, "tb: %0d memory words differ from the model", errors);
    endtask

    task check_all();
      wait_idle();
      check_registers();
      check_log();
      check_memory();
      $display("tb: %0d AR, %0d R beats, %0d AW, %0d W beats, most reads in flight %0d, %0d error beats",
               mem.ar_count, mem.r_beats, mem.aw_count, mem.w_beats, mem.rd_outstanding_max,
               mem.rd_error_beats);
    endtask

    // Memory words as they were before a job ran, for bytes it must leave alone
    logic [63:0] saved [logic [47:0]];
    bit          model_line_set [logic [41:0]];

    function void save_region(input logic [47:0] base, input int unsigned bytes);
      for (logic [47:0] a = base & ~48'd7; a < base + 48'(bytes); a += 8) saved[a] = mem.read64(a);
    endfunction

    function logic [7:0] tb_byte(input logic [47:0] a);
      logic [63:0] w;
      w = mem.read64({a[47:3], 3'd0});
      return w[8*a[2:0]+:8];
    endfunction

    function logic [7:0] model_byte(input logic [47:0] a);
      logic [63:0] w;
      w = emp_model_mem_read(64'({a[47:3], 3'd0}));
      return w[8*a[2:0]+:8];
    endfunction

    function logic [7:0] saved_byte(input logic [47:0] a);
      logic [63:0] w;
      if (!saved.exists({a[47:3], 3'd0})) $fatal(1, "tb: no saved copy of %h", a);
      w = saved[{a[47:3], 3'd0}];
      return w[8*a[2:0]+:8];
    endfunction

    // Bytes against the model, or against the saved image; returns the mismatches
    function int expect_bytes(input string what, input logic [47:0] base, input longint unsigned bytes,
                              input bit from_model);
      int errors;
      logic [7:0] seen;
      logic [7:0] expected;
      errors = 0;
      for (longint unsigned i = 0; i < bytes; i++) begin
        seen = tb_byte(base + 48'(i));
        expected = from_model ? model_byte(base + 48'(i)) : saved_byte(base + 48'(i));
        if (seen !== expected) begin
          errors++;
          if (errors <= mem.print_limit)
            $display("tb: %s byte %h holds %h, %s %h", what, base + 48'(i), seen, from_model ? "model" : "before",
                     expected);
        end
      end
      return errors;
    endfunction

    // The model takes the testbench image of a range it could not predict
    function void model_take_region(input logic [47:0] base, input longint unsigned bytes);
      for (logic [47:0] a = base & ~48'd7; a < base + 48'(bytes); a += 8) emp_model_mem_write(64'(a), mem.read64(a));
    endfunction

    // Pattern lines reach the model once each
    function void model_take_pattern(input logic [47:0] addr, input int unsigned bytes);
      logic [LINE_BITS-1:0] line;
      for (logic [47:0] a = addr & ~48'd63; a < addr + 48'(bytes); a += 64) begin
        if (model_line_set.exists(a[47:6])) continue;
        model_line_set[a[47:6]] = 1'b1;
        line = mem.pattern_line(a);
        for (int w = 0; w < 8; w++) emp_model_mem_write(64'(a) + 64'(8 * w), line[64*w+:64]);
      end
    endfunction

    function void tb_record(input int q, input int unsigned slot, output logic [63:0] cookie,
                            output logic [31:0] status, output logic [31:0] bag);
      logic [63:0] w;
      cookie = mem.read64(q_cpl[q] + 48'(16 * slot));
      w = mem.read64(q_cpl[q] + 48'(16 * slot + 8));
      status = w[31:0];
      bag = w[63:32];
    endfunction

    function void model_record(input int q, input int unsigned slot, output logic [63:0] cookie,
                               output logic [31:0] status, output logic [31:0] bag);
      logic [63:0] w;
      cookie = emp_model_mem_read(64'(q_cpl[q] + 48'(16 * slot)));
      w = emp_model_mem_read(64'(q_cpl[q] + 48'(16 * slot + 8)));
      status = w[31:0];
      bag = w[63:32];
    endfunction

    function int unsigned out_bytes_of(input desc_t desc);
      return desc.num_bags * slots[q_domain[desc.q]][desc.slot].dim * (desc.out_bf16 ? 2 : 4);
    endfunction

    // Output with its guard bytes, and the whole completion ring
    function void save_job(input desc_t desc);
      save_region(48'(desc.out_addr) - GUARD_BYTES, out_bytes_of(desc) + 2 * GUARD_BYTES);
    endfunction

    task apb_write_raw(input logic [15:0] addr, input logic [31:0] data, input logic [2:0] prot = PRIV);
      logic [31:0] rdata;
      logic err;
      apb_xfer(1'b1, addr, data, 4'hF, prot, rdata, err);
      if (err) $fatal(1, "apb: write %h = %h refused", addr, data);
    endtask

    // Doorbell the model does not see, for jobs it must not run
    task ring_doorbell_raw(input int q);
      apb_write_raw(qreg(q, QREG_TAIL), q_tail[q], USER);
    endtask

    task wait_cycles(input int n);
      repeat (n) @(posedge vif.clk);
    endtask

    // Abort

    // Writes ABORT and waits for ABORT_DONE. At the cycle it rises, nothing of the queue may be in flight.
    task abort_queue(input int q, input int timeout, input bit mirror = 1'b1);
      logic [31:0] value;
      int d;
      int waits;
      d = q_domain[q];
      if (mirror) apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      else apb_write_raw(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      read_reg(qreg(q, QREG_CTRL), value);
      if (value[QCTRL_ENABLE_BIT]) $fatal(1, "tb: queue %0d CTRL %h after ABORT, ENABLE still set", q, value);
      read_reg(qreg(q, QREG_STATUS), value);
      @(negedge vif.clk);
      if (!value[QSTATUS_ABORTING_BIT] && !vif.irq[q])
        $fatal(1, "tb: queue %0d STATUS %h after ABORT without ABORT_DONE", q, value);

      // A second ABORT while the queue is still aborting changes nothing
      if (value[QSTATUS_ABORTING_BIT]) apb_write_raw(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      waits = 0;
      while (!vif.irq[q]) begin
        @(negedge vif.clk);
        waits++;
        if (waits > timeout) $fatal(1, "tb: queue %0d no ABORT_DONE %0d cycles after ABORT", q, timeout);
      end
      $display("tb: queue %0d ABORT_DONE at cycle %0d, domain %0d reads in flight %0d, queue writes in flight %0d",
               q, vif.cycle, d, mem.rd_out_dom[d], mem.wr_out_q[q]);
      if (mem.rd_out_dom[d] != 0)
        $fatal(1, "tb: ABORT_DONE with %0d reads of domain %0d in flight", mem.rd_out_dom[d], d);
      if (mem.wr_out_q[q] != 0) $fatal(1, "tb: ABORT_DONE with %0d writes of queue %0d in flight", mem.wr_out_q[q], q);
      read_reg(qreg(q, QREG_STATUS), value);
      if (value[QSTATUS_BUSY_BIT] || value[QSTATUS_ABORTING_BIT])
        $fatal(1, "tb: queue %0d STATUS %h after ABORT_DONE", q, value);
    endtask

    // Every started job has its own result or ABORTED; later slots and their outputs are untouched
    task check_abort_records(input int q, input desc_t jobs[$], input int unsigned started,
                             output int unsigned aborted);
      longint unsigned cpl_addr;
      longint unsigned out_addr;
      int unsigned bag_bytes;
      int unsigned num_bags;
      int unsigned code;
      int unsigned bag;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] bag_seen;
      logic [63:0] m_cookie;
      logic [31:0] m_status;
      logic [31:0] m_bag;
      logic [47:0] out;
      int errors;
      aborted = 0;
      errors = 0;
      foreach (jobs[i]) begin
        out = 48'(jobs[i].out_addr);
        errors += expect_bytes("guard", out - GUARD_BYTES, GUARD_BYTES, 1'b0);
        errors += expect_bytes("guard", out + 48'(out_bytes_of(jobs[i])), GUARD_BYTES, 1'b0);
        if (i >= started) begin
          errors += expect_bytes($sformatf("record %0d", i), q_cpl[q] + 48'(16 * i), 16, 1'b0);
          errors += expect_bytes($sformatf("output of job %0d", i), out, out_bytes_of(jobs[i]), 1'b0);
          $display("tb: queue %0d slot %0d not started, no record", q, i);
          continue;
        end
        if (emp_model_job(q, i, cpl_addr, out_addr, bag_bytes, num_bags, code, bag) == 0)
          $fatal(1, "tb: model has no job %0d of queue %0d", i, q);
        tb_record(q, i, cookie, status, bag_seen);
        model_record(q, i, m_cookie, m_status, m_bag);
        $display("tb: queue %0d job %0d code %h bag %0d, model code %h bag %0d", q, i, status[7:0], bag_seen, code, bag);
        if (status[7:0] == code[7:0]) begin
          if (cookie !== m_cookie || status !== m_status || bag_seen !== m_bag)
            $fatal(1, "tb: record %0d of queue %0d is %h %h %h, model %h %h %h", i, q, cookie, status, bag_seen,
                   m_cookie, m_status, m_bag);
          errors += expect_bytes($sformatf("output of job %0d", i), out, 64'(num_bags) * bag_bytes, 1'b1);
        end else if (status[7:0] == CODE_ABORTED) begin
          aborted++;
          if (cookie !== jobs[i].cookie || status !== {m_status[31], 23'd0, CODE_ABORTED} || bag_seen > bag)
            $fatal(1, "tb: aborted record %0d of queue %0d is %h %h %h (cookie %h, BAG at most %0d)", i, q, cookie,
                   status, bag_seen, jobs[i].cookie, bag);
          errors += expect_bytes($sformatf("output of job %0d", i), out, 64'(bag_seen) * bag_bytes, 1'b1);
          errors += expect_bytes($sformatf("output of job %0d", i), out + 48'(bag_seen * bag_bytes),
                                 64'(num_bags - bag_seen) * bag_bytes, 1'b0);
        end else begin
          $fatal(1, "tb: record %0d of queue %0d has code %h, model %h", i, q, status[7:0], code);
        end
      end
      if (errors != 0) $fatal(1, "tb: %0d bytes of queue %0d differ after the abort", errors, q);
    endtask

    // Exactly one record write per started job, in ring order, from the write log
    function void check_record_writes(input int q, input int log_start, input int unsigned started);
      int unsigned found;
      logic [47:0] ring_end;
      ring_end = q_cpl[q] + 48'(16 << q_log2[q]);
      found = 0;
      for (int i = log_start; i < mem.wlog_id.size(); i++) begin
        if (mem.wlog_id[i] != 6'(q) || mem.wlog_addr[i] < q_cpl[q] || mem.wlog_addr[i] >= ring_end) continue;
        if (found < started && mem.wlog_addr[i] != ((q_cpl[q] + 48'(16 * found)) & ~48'd63))
          $fatal(1, "tb: record write %0d of queue %0d to %h", found, q, mem.wlog_addr[i]);
        found++;
      end
      if (found != started) $fatal(1, "tb: queue %0d wrote %0d records for %0d started jobs", q, found, started);
    endfunction

    // Log after an abort: one ABORTED entry per aborted record of the queue, in ring order,
    // and the model's entries for everything else
    task check_abort_log(input int q, input desc_t jobs[$], input int unsigned started);
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [63:0] cookie;
      logic [63:0] detail;
      logic [63:0] r_cookie;
      logic [31:0] r_status;
      logic [31:0] r_bag;
      int unsigned mi;
      longint unsigned mc;
      longint unsigned md;
      int count;
      int model_count;
      int next_model;
      int unsigned expect_q [$];
      read_reg(REG_LOG_STATUS, status);
      count = int'(status[4:0]);
      model_count = emp_model_log_count();
      for (int i = 0; i < int'(started); i++) begin
        tb_record(q, i, r_cookie, r_status, r_bag);
        if (r_status[7:0] != CODE_OK) expect_q.push_back(i);
      end
      next_model = 0;
      for (int i = 0; i < count; i++) begin
        read_reg(REG_LOG_INFO, info);
        read_reg(REG_LOG_COOKIE_LO, lo);
        read_reg(REG_LOG_COOKIE_HI, hi);
        cookie = {hi, lo};
        read_reg(REG_LOG_DETAIL_LO, lo);
        read_reg(REG_LOG_DETAIL_HI, hi);
        detail = {hi, lo};
        if (info[11:8] == q[3:0] && info[7:0] == CODE_ABORTED) begin
          if (expect_q.size() == 0) $fatal(1, "tb: extra ABORTED log entry for queue %0d", q);
          if (cookie !== jobs[expect_q[0]].cookie || detail !== 64'd0)
            $fatal(1, "tb: ABORTED log entry cookie %h detail %h, job %0d has cookie %h", cookie, detail, expect_q[0],
                   jobs[expect_q[0]].cookie);
          void'(expect_q.pop_front());
        end else begin
          if (next_model >= model_count) $fatal(1, "tb: log entry %h %h %h not in the model", info, cookie, detail);
          emp_model_log_get(next_model, mi, mc, md);
          if (info != mi || cookie != mc || detail != md)
            $fatal(1, "tb: log entry %h %h %h, model %h %h %h", info, cookie, detail, mi, mc, md);
          next_model++;
        end
        apb_write(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER);
      end
      if (expect_q.size() != 0) $fatal(1, "tb: %0d ABORTED records of queue %0d without a log entry", expect_q.size(), q);
      if (next_model != model_count) $fatal(1, "tb: log lacks %0d entries of the model", model_count - next_model);
    endtask

    // Registers of an aborted queue, then IRQ_STATUS cleared
    task check_abort_registers(input int q, input int unsigned started, input logic [31:0] count_before,
                               input int unsigned aborted);
      logic [31:0] value;
      read_reg(qreg(q, QREG_HEAD), value);
      if (value != started)
        $fatal(1, "tb: queue %0d HEAD %0d after the abort, %0d jobs started before", q, value, started);
      read_reg(qreg(q, QREG_CPL_COUNT), value);
      if (value != count_before + started)
        $fatal(1, "tb: queue %0d CPL_COUNT %0d after the abort, expected %0d", q, value, count_before + started);
      read_reg(qreg(q, QREG_CTRL), value);
      if (value != 0) $fatal(1, "tb: queue %0d CTRL %h after the abort", q, value);
      read_reg(qreg(q, QREG_STATUS), value);
      if (value != 0) $fatal(1, "tb: queue %0d STATUS %h after the abort", q, value);
      read_reg(qreg(q, QREG_IRQ_STATUS), value);
      if (value[2:0] != {1'b1, aborted != 0, started != 0})
        $fatal(1, "tb: queue %0d IRQ_STATUS %h after the abort (%0d records, %0d aborted)", q, value, started, aborted);
      apb_write(qreg(q, QREG_IRQ_STATUS), 32'h7, USER);
    endtask

    // Traffic counters of a domain and queue, compared after the queue went quiet
    longint unsigned quiet_counts [4];

    function void quiet_snapshot(input int q);
      quiet_counts[0] = mem.ar_count_dom[q_domain[q]];
      quiet_counts[1] = mem.r_beats_dom[q_domain[q]];
      quiet_counts[2] = mem.aw_count_q[q];
      quiet_counts[3] = mem.b_count_q[q];
    endfunction

    function void quiet_check(input int q);
      if (mem.ar_count_dom[q_domain[q]] != quiet_counts[0] || mem.r_beats_dom[q_domain[q]] != quiet_counts[1] ||
          mem.aw_count_q[q] != quiet_counts[2] || mem.b_count_q[q] != quiet_counts[3])
        $fatal(1, "tb: traffic after ABORT_DONE: domain %0d AR %0d R %0d, queue %0d AW %0d B %0d (were %0d %0d %0d %0d)",
               q_domain[q], mem.ar_count_dom[q_domain[q]], mem.r_beats_dom[q_domain[q]], q, mem.aw_count_q[q],
               mem.b_count_q[q], quiet_counts[0], quiet_counts[1], quiet_counts[2], quiet_counts[3]);
    endfunction

    // Re-enables an aborted queue and runs one clean job on it
    task reenable_and_run(input int q, input int slot, input int unsigned started, input desc_t jobs[$]);
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      foreach (jobs[i]) model_take_region(48'(jobs[i].out_addr) - GUARD_BYTES, out_bytes_of(jobs[i]) + 2 * GUARD_BYTES);
      model_take_region(q_cpl[q], 16 << q_log2[q]);
      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      q_tail[q] = 0;
      q_posted[q] = started;
      lens = '{3, 0, 5};
      for (int i = 0; i < 8; i++) rows.push_back(urand(slots[q_domain[q]][slot].rows));
      build_job(q, slot, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
    endtask

    // Tests

    // One queue, BF16 sum
    task test_bf16_sum();
      desc_t desc;
      int nbags;
      int unsigned lens[$];
      longint rows[$];
      setup_domain(0);
      setup_slot(0, 0, 200, 128, 64, FMT_BF16);
      setup_queue(0, 0, 3);

      lens = '{3, 5};
      rows = '{0, 1, 2, 10, 20, 30, 40, 199};
      mem.set_backpressure(1'b0);
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      wait_idle();
      if ($test$plusargs("FIRST_ONLY")) begin
        check_all();
        return;
      end

      mem.set_backpressure(1'b1);
      for (int j = 0; j < 10; j++) begin
        lens.delete();
        rows.delete();
        nbags = urange(1, 8);
        for (int b = 0; b < nbags; b++) begin
          lens.push_back(urange(1, 12));
          for (int i = 0; i < int'(lens[b]); i++) rows.push_back(urand(200));
        end
        build_job(0, 0, MODE_SUM, urand(2), urand(2), j % 3 == 2, lens, rows, desc);
        post_job(desc, j % 2 == 1);
      end
      ring_doorbell(0);
      check_all();
    endtask

    // Several queues and domains with random jobs
    task test_multi();
      desc_t desc;
      int unsigned fmt;
      int unsigned dim;
      int unsigned stride;
      int unsigned rb;
      int unsigned remaining [NUM_QUEUES];
      int queues[$];
      int q;
      for (int d = 0; d < 4; d++) begin
        setup_domain(d, urange(1, 8));
        for (int s = 0; s < SLOTS_PER_DOMAIN; s++) begin
          fmt = urand(4);
          dim = 8 * (urand(6) == 0 ? 64 : urange(1, 24));
          rb = row_bytes(fmt, dim);
          stride = urand(5) == 0 ? 4 * urange(1, (rb + 3) / 4) : ((rb + 3) & ~3) + 4 * urand(20);
          setup_slot(d, s, urange(20, 150), stride, dim, fmt, 1'b1, urand(2));
        end
      end
      queues = '{0, 1, 2, 3, 5, 9, 14};
      foreach (queues[i]) begin
        setup_queue(queues[i], i % 4, urange(2, 4), queues[i] == 9, queues[i] == 14);
        remaining[queues[i]] = 8;
      end
      for (int n = 0; n < 8 * queues.size(); n++) begin
        do q = queues[urand(queues.size())]; while (remaining[q] == 0);
        remaining[q]--;
        random_job(q, urand(SLOTS_PER_DOMAIN), desc, 6, 10, (q == 9 && urand(4) == 0) ? 3 : (q == 2 ? 5 : 0));
        post_job(desc);
      end
      check_all();
    endtask

    // Edge values of the dims test

    // FP32, FP16 and BF16 elements as stored. The first EDGE_FINITE are finite.
    localparam int unsigned EDGE_COUNT = 20;
    localparam int unsigned EDGE_FINITE = 15;

    function logic [31:0] edge_value(input int unsigned fmt, input int unsigned k);
      logic [31:0] fp32 [EDGE_COUNT];
      logic [15:0] fp16 [EDGE_COUNT];
      logic [15:0] bf16 [EDGE_COUNT];
      // The four FP32 values after -max lie halfway between two BF16 values, so a BF16 output
      // takes the even one. 0x7F7F8000 rounds up to infinity.
      fp32 = '{32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h8000_0001, 32'h807F_FFFF,
               32'h0080_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h3380_0000, 32'h7F7F_FFFF,
               32'hFF7F_FFFF, 32'h3F80_8000, 32'hBF81_8000, 32'h007F_8000, 32'h7F7F_8000,
               32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001, 32'hFFA0_0001};
      fp16 = '{16'h0000, 16'h8000, 16'h0001, 16'h8001, 16'h83FF, 16'h0400, 16'h3C00, 16'hBC00, 16'h03FF,
               16'h7BFF, 16'hFBFF, 16'h0200, 16'h3C01, 16'hB555, 16'h7800,
               16'h7C00, 16'hFC00, 16'h7E00, 16'h7C01, 16'hFE01};
      bf16 = '{16'h0000, 16'h8000, 16'h0001, 16'h8001, 16'h807F, 16'h0080, 16'h3F80, 16'hBF80, 16'h3380,
               16'h7F7F, 16'hFF7F, 16'h007F, 16'h3F81, 16'h0040, 16'hC2F7,
               16'h7F80, 16'hFF80, 16'h7FC0, 16'h7F81, 16'hFFC1};
      case (fmt)
        FMT_FP32: return fp32[k];
        FMT_FP16: return {16'd0, fp16[k]};
        default:  return {16'd0, bf16[k]};
      endcase
    endfunction

    // INT8 scale and bias. Pairs 0 to 9 give finite elements, and 10 to 15 overflow or carry an
    // infinity or a NaN. Pair 7 (0.1, 1.1) tells a fused multiply-add from two roundings.
    function void int8_pair(input int unsigned k, output logic [31:0] scale, output logic [31:0] bias);
      logic [31:0] scales [16];
      logic [31:0] biases [16];
      scales = '{32'h3F80_0000, 32'hBF80_0000, 32'h3F80_0000, 32'h0000_0000, 32'h8000_0000, 32'h0000_0001,
                 32'h0040_0000, 32'h3DCC_CCCD, 32'h2F80_0000, 32'h0000_0000, 32'h7F7F_FFFF, 32'h7F00_0000,
                 32'h7F80_0000, 32'h7FC0_0000, 32'h3F80_0000, 32'h3F80_0000};
      biases = '{32'h0000_0000, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000, 32'h0000_0000, 32'h0000_0000,
                 32'h8000_0001, 32'h3F8C_CCCD, 32'h3F80_0000, 32'h0000_0000, 32'h0000_0000, 32'hFF80_0000,
                 32'h0000_0000, 32'h0000_0000, 32'h7F80_0000, 32'h7F80_0001};
      scale = scales[k];
      bias = biases[k];
      if (k == 9) begin
        scale = {1'($urandom), 8'(urange(115, 125)), 23'($urandom)};
        bias = {1'($urandom), 8'(urange(110, 125)), 23'($urandom)};
      end
    endfunction

    // Finite edge weights half the time, an infinity or a NaN one time in 30
    function logic [31:0] edge_weight();
      logic [31:0] finite [11];
      logic [31:0] special [4];
      int unsigned r;
      finite = '{32'h0000_0000, 32'h8000_0000, 32'h3F80_0000, 32'hBF80_0000, 32'hC020_0000, 32'h0000_0001,
                 32'h807F_FFFF, 32'h7F7F_FFFF, 32'h3DCC_CCCD, 32'h0080_0000, 32'hF180_0000};
      special = '{32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001};
      r = urand(30);
      if (r == 0) return special[urand(4)];
      if (r < 15) return finite[urand(11)];
      return rand_fp32(1'b0);
    endfunction

    // Rows 0 to 15 hold finite edge values, 16 to 23 any edge value, 24 to 26 one value each
    // (-0, +0 and the negative smallest subnormal) and the rest random values
    localparam int unsigned DIMS_ROWS = 40;
    localparam int unsigned DIMS_SPECIAL_ROW = 16;
    localparam int unsigned DIMS_NEG_ZERO_ROW = 24;
    localparam int unsigned DIMS_POS_ZERO_ROW = 25;
    localparam int unsigned DIMS_NEG_TINY_ROW = 26;
    localparam int unsigned DIMS_RANDOM_ROW = 27;

    task dims_edge_rows(input int d, input int s);
      byte unsigned data[$];
      byte unsigned q_edges [5];
      logic [31:0] scale;
      logic [31:0] bias;
      logic [31:0] v;
      int unsigned k;
      int unsigned fmt;
      int unsigned dim;
      fmt = slots[d][s].fmt;
      dim = slots[d][s].dim;
      for (int unsigned r = 0; r < DIMS_RANDOM_ROW; r++) begin
        data.delete();
        if (fmt == FMT_INT8) begin
          q_edges = '{8'h80, 8'h7F, 8'h00, 8'hFF, 8'h01};
          for (int unsigned e = 0; e < dim; e++) begin
            case (r)
              DIMS_NEG_ZERO_ROW, DIMS_POS_ZERO_ROW: data.push_back(8'h00);
              DIMS_NEG_TINY_ROW: data.push_back(8'hFF);
              default: data.push_back(urand(4) == 0 ? 8'($urandom) : q_edges[urand(5)]);
            endcase
          end
          case (r)
            DIMS_NEG_ZERO_ROW: int8_pair(1, scale, bias);
            DIMS_POS_ZERO_ROW: int8_pair(2, scale, bias);
            DIMS_NEG_TINY_ROW: int8_pair(5, scale, bias);
            default: int8_pair(r < DIMS_SPECIAL_ROW ? r % 10 : 10 + r % 6, scale, bias);
          endcase
          push32(data, scale);
          push32(data, bias);
        end else begin
          for (int unsigned e = 0; e < dim; e++) begin
            case (r)
              DIMS_NEG_ZERO_ROW: v = edge_value(fmt, 1);
              DIMS_POS_ZERO_ROW: v = edge_value(fmt, 0);
              DIMS_NEG_TINY_ROW: v = edge_value(fmt, 3);
              default: begin
                k = urand(r < DIMS_SPECIAL_ROW ? EDGE_FINITE : EDGE_COUNT);
                v = edge_value(fmt, urand(4) == 0 ? urand(2) : k);
              end
            endcase
            push_element(data, fmt, v);
          end
        end
        write_row(d, s, r, data);
      end
    endtask

    // Bag 0 is four -0 rows, and bag 1 sums to the negative smallest subnormal, which a mean of
    // three rounds to -0. The other bags mix the rows at random, and one of them is empty when
    // asked.
    function void dims_bags(input int unsigned num_bags, input bit empty, ref int unsigned lens[$],
                            ref longint rows[$]);
      int unsigned kind;
      int unsigned empty_bag;
      int unsigned r;
      lens = '{4, 3};
      rows = '{DIMS_NEG_ZERO_ROW, DIMS_NEG_ZERO_ROW, DIMS_NEG_ZERO_ROW, DIMS_NEG_ZERO_ROW,
               DIMS_NEG_TINY_ROW, DIMS_POS_ZERO_ROW, DIMS_NEG_ZERO_ROW};
      empty_bag = empty ? urange(2, num_bags - 1) : num_bags;
      for (int unsigned b = 2; b < num_bags; b++) begin
        kind = urand(4);
        if (b == empty_bag) lens.push_back(0);
        else if (kind == 3) lens.push_back(urange(1, 4));
        else lens.push_back(urange(0, 9));
        for (int unsigned i = 0; i < lens[b]; i++) begin
          r = urand(20);
          if (kind == 3) rows.push_back(DIMS_NEG_ZERO_ROW + urand(3));
          else if (kind == 2 || r < 9) rows.push_back(urand(DIMS_SPECIAL_ROW));
          else if (r < 12) rows.push_back(DIMS_SPECIAL_ROW + urand(DIMS_NEG_ZERO_ROW - DIMS_SPECIAL_ROW));
          else if (r < 15) rows.push_back(DIMS_NEG_ZERO_ROW + urand(3));
          else rows.push_back(DIMS_RANDOM_ROW + urand(DIMS_ROWS - DIMS_RANDOM_ROW));
        end
      end
    endfunction

    // Every format at dimensions 8 and 512, each in every mode and both output formats
    task test_dims();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      byte unsigned data[$];
      int unsigned order[$];
      int unsigned combo;
      int unsigned pick;
      int unsigned mode;
      int d;
      int s;
      desc_t jobs[$];
      longint unsigned cpl_addr;
      longint unsigned out_addr;
      int unsigned bag_bytes;
      int unsigned num_bags;
      int unsigned code;
      int unsigned bag;
      int unsigned done;
      int unsigned n;
      int f;
      int size;
      longint unsigned elements;
      logic [31:0] element;
      int unsigned seen [2][4];
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, DIMS_ROWS, 32, 8, FMT_FP32, 1'b1, 1'b1);
      setup_slot(0, 1, DIMS_ROWS, 2052, 512, FMT_FP32, 1'b1, 1'b1);
      setup_slot(0, 2, DIMS_ROWS, 1028, 512, FMT_BF16, 1'b1, 1'b1);
      setup_slot(0, 3, DIMS_ROWS, 520, 512, FMT_INT8, 1'b1, 1'b1);
      setup_slot(1, 0, DIMS_ROWS, 16, 8, FMT_INT8, 1'b1, 1'b1);
      setup_slot(1, 1, DIMS_ROWS, 16, 8, FMT_FP16, 1'b1, 1'b1);
      setup_slot(1, 2, DIMS_ROWS, 1024, 512, FMT_FP16, 1'b1, 1'b1);
      setup_slot(1, 3, DIMS_ROWS, 20, 8, FMT_BF16, 1'b1, 1'b1);
      for (d = 0; d < 2; d++)
        for (s = 0; s < SLOTS_PER_DOMAIN; s++) dims_edge_rows(d, s);
      for (int q = 0; q < 4; q++) setup_queue(q, q % 2, 3);

      // Slot, mode and output format, each combination once in random order
      for (int unsigned c = 0; c < 2 * SLOTS_PER_DOMAIN * 4 * 2; c++) order.push_back(c);
      for (int unsigned i = order.size() - 1; i > 0; i--) begin
        pick = urand(i + 1);
        combo = order[i];
        order[i] = order[pick];
        order[pick] = combo;
      end

      foreach (order[i]) begin
        combo = order[i];
        d = combo / 32;
        s = (combo / 8) % 4;
        mode = (combo / 2) % 4;
        dims_bags(slots[d][s].dim == 8 ? 16 : 5, mode == MODE_MEAN || mode == MODE_MAX, lens, rows);
        build_job(d + 2 * urand(2), s, mode, urand(2), urand(2), combo % 2, lens, rows, desc);
        if (mode == MODE_WSUM) begin
          data.delete();
          for (int unsigned k = 0; k < desc.num_indices; k++) push32(data, edge_weight());
          mem_write_bytes(desc.weight_addr[47:0], data);
        end
        post_job(desc);
        jobs.push_back(desc);
      end
      check_all();

      // Every job completes, and both output formats show each class of edge value
      done = 0;
      for (int q = 0; q < 4; q++) begin
        n = 0;
        while (emp_model_job(q, n, cpl_addr, out_addr, bag_bytes, num_bags, code, bag) != 0) begin
          if (code != 0) $fatal(1, "tb: job %0d of queue %0d ends with code %h", n, q, code);
          n++;
        end
        done += n;
      end
      if (done != jobs.size()) $fatal(1, "tb: the model completed %0d of %0d jobs", done, jobs.size());

      seen = '{default: 0};
      foreach (jobs[j]) begin
        f = jobs[j].out_bf16;
        size = f ? 2 : 4;
        elements = 64'(jobs[j].num_bags) * slots[jobs[j].q % 2][jobs[j].slot].dim;
        for (longint unsigned a = 0; a < elements; a++) begin
          element = '0;
          for (int k = 0; k < size; k++)
            element[8*(k+4-size)+:8] = tb_byte(jobs[j].out_addr[47:0] + 48'(a * 64'(size) + 64'(k)));
          if (element == 32'h8000_0000) seen[f][0]++;
          else if (element[30:23] == 8'hFF && element[22:0] != 0) seen[f][1]++;
          else if (element[30:23] == 8'hFF) seen[f][2]++;
          else if (element[30:23] == 8'h00 && element[22:0] != 0) seen[f][3]++;
        end
      end
      for (f = 0; f < 2; f++) begin
        $display("dims: %s outputs hold %0d -0, %0d NaN, %0d infinite and %0d subnormal elements",
                 f ? "BF16" : "FP32", seen[f][0], seen[f][1], seen[f][2], seen[f][3]);
        if (seen[f][0] == 0 || seen[f][1] == 0 || seen[f][2] == 0 || seen[f][3] == 0)
          $fatal(1, "tb: some class of edge value is missing from the %s outputs", f ? "BF16" : "FP32");
      end
    endtask

    // Empty bags, bags of one, offsets not starting at zero, a job without indices
    task test_empty_one();
      desc_t desc;
      int nbags;
      int unsigned lens[$];
      longint rows[$];
      setup_domain(0);
      setup_slot(0, 0, 64, 256, 128, FMT_BF16);
      setup_slot(0, 1, 64, 96, 24, FMT_FP32);
      setup_slot(0, 2, 64, 40, 32, FMT_INT8);
      setup_queue(0, 0, 4);
      for (int j = 0; j < 12; j++) begin
        lens.delete();
        rows.delete();
        nbags = urange(1, 9);
        for (int b = 0; b < nbags; b++) begin
          lens.push_back(urand(2));
          if (lens[b] == 1) rows.push_back(urand(64));
        end
        build_job(0, j % 3, j % 4, urand(2), urand(2), urand(2), lens, rows, desc, j % 4 == 1 ? 3 : 0);
        post_job(desc);
      end
      lens = '{0, 0, 0};
      rows.delete();
      build_job(0, 0, MODE_MEAN, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      lens = '{0};
      build_job(0, 1, MODE_MAX, 1'b1, 1'b1, 1'b1, lens, rows, desc);
      post_job(desc);
      check_all();
    endtask

    // A single bag of one row at dimension 64
    task test_bag_one();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      setup_domain(0);
      setup_slot(0, 0, 16, 128, 64, FMT_BF16);
      setup_queue(0, 0, 2);
      lens = '{1};
      rows = '{5};
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      check_all();
    endtask

    // Indices at and above the row count under both policies
    task test_oob_zero();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      setup_domain(0);
      setup_slot(0, 0, 50, 128, 64, FMT_BF16);
      setup_slot(0, 1, 50, 72, 16, FMT_FP32);
      setup_queue(0, 0, 4, 1'b0);
      setup_queue(1, 0, 3, 1'b1);
      for (int m = 0; m < 4; m++) begin
        lens = '{1, 3, 4, 2};
        rows = '{50, 50, 0, 49, 50, 1, -1, 2, 51, 50};
        build_job(0, m % 2, m, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        post_job(desc);
        rows = '{50, 50, 0, 49, 64'h7FFF_FFFF_FFFF_FFFF, 1, 64'h1_0000_0000, 2, 51, 50};
        build_job(0, m % 2, m, 1'b1, 1'b0, 1'b1, lens, rows, desc);
        post_job(desc);
      end
      lens = '{2, 3, 2};
      rows = '{1, 2, 3, 4, 50, 5, 6};
      build_job(1, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      lens = '{2, 2};
      rows = '{1, 2, 3, 4};
      build_job(1, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      lens = '{1, 1};
      rows = '{-2, 3};
      build_job(1, 1, MODE_MAX, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      check_all();
    endtask

    // A 72-byte stride whose rows straddle 4 KB pages
    task test_stride72();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      longint straddle [SLOTS_PER_DOMAIN][$];
      setup_domain(0);
      setup_slot(0, 0, 400, 72, 16, FMT_FP32);
      setup_slot(0, 1, 400, 72, 64, FMT_BF16);
      setup_slot(0, 2, 400, 72, 56, FMT_INT8);
      setup_slot(0, 3, 400, 72, 32, FMT_FP16);
      setup_queue(0, 0, 4);
      for (int s = 0; s < SLOTS_PER_DOMAIN; s++)
        for (int r = 0; r < 400; r++)
          if ((72 * r) % 4096 + int'(row_bytes(slots[0][s].fmt, slots[0][s].dim)) > 4096) straddle[s].push_back(r);
      for (int j = 0; j < 12; j++) begin
        lens.delete();
        rows.delete();
        for (int b = 0; b < 4; b++) begin
          lens.push_back(urange(1, 6));
          for (int i = 0; i < int'(lens[b]); i++)
            rows.push_back(urand(2) == 0 ? straddle[j % 4][urand(straddle[j % 4].size())] : urand(400));
        end
        build_job(0, j % 4, (j / 4) % 4, 1'b0, 1'b0, urand(2), lens, rows, desc);
        post_job(desc);
      end
      check_all();
    endtask

    // Signed zeros, NaN and infinity through sum, mean and max
    task test_negzero();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      byte unsigned data[$];
      setup_domain(0);
      setup_slot(0, 0, 16, 64, 16, FMT_FP32, 1'b0);
      setup_slot(0, 1, 16, 64, 32, FMT_BF16, 1'b0);
      setup_queue(0, 0, 4);
      // Rows: 0 -0, 1 +0, 2 NaN, 3 +inf, 4 -inf, 5 random, 6 random negative
      for (int s = 0; s < 2; s++) begin
        data.delete();
        const_row(data, slots[0][s].fmt, slots[0][s].dim, 32'h8000_0000, 16'h8000);
        write_row(0, s, 0, data);
        data.delete();
        const_row(data, slots[0][s].fmt, slots[0][s].dim, 32'h0000_0000, 16'h0000);
        write_row(0, s, 1, data);
        data.delete();
        const_row(data, slots[0][s].fmt, slots[0][s].dim, 32'h7FA0_0001, 16'hFFA1);
        write_row(0, s, 2, data);
        data.delete();
        const_row(data, slots[0][s].fmt, slots[0][s].dim, 32'h7F80_0000, 16'h7F80);
        write_row(0, s, 3, data);
        data.delete();
        const_row(data, slots[0][s].fmt, slots[0][s].dim, 32'hFF80_0000, 16'hFF80);
        write_row(0, s, 4, data);
        for (int r = 5; r < 16; r++) begin
          data.delete();
          rand_row(data, slots[0][s].fmt, slots[0][s].dim, 1'b0);
          write_row(0, s, r, data);
        end
      end
      for (int s = 0; s < 2; s++) begin
        for (int m = 0; m < 4; m++) begin
          if (m == MODE_WSUM) continue;
          lens = '{4, 1, 2, 2, 5, 2, 3, 2, 1, 6};
          rows = '{0, 0, 0, 0,  0,  0, 1,  1, 0,  0, 0, 0, 0, 0,  0, 5,  0, 2, 6,  3, 4,  2,  6, 0, 5, 0, 5, 0};
          build_job(0, s, m, 1'b0, 1'b0, m == MODE_SUM, lens, rows, desc);
          post_job(desc);
        end
      end
      check_all();
    endtask

    // Malformed descriptors, offsets and array reads; every code in one ring
    task test_malformed();
      desc_t desc;
      desc_t good;
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] ring_line;
      byte unsigned data[$];
      setup_domain(0);
      setup_slot(0, 0, 64, 128, 32, FMT_FP32);
      setup_slot(0, 1, 64, 64, 32, FMT_BF16);
      setup_queue(0, 0, 5, 1'b1);
      setup_queue(1, 0, 2, 1'b0);
      lens = '{2, 3, 1};
      rows = '{1, 2, 3, 4, 5, 6};

      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, good);
      post_job(good);
      build_job(0, 2, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      build_job(0, 3, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.ctrl_extra = 32'h0000_0004;
      post_job(desc);
      build_job(0, 1, MODE_MAX, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.ctrl_extra = 32'h8000_0000;
      post_job(desc);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.rsvd0 = 32'd1;
      post_job(desc);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.rsvd1 = 64'h100;
      post_job(desc);
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.index_addr[50] = 1'b1;
      post_job(desc);
      build_job(0, 0, MODE_WSUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.weight_addr[63] = 1'b1;
      post_job(desc);
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.weight_addr = 64'hFFFF_0000_0000_0003;
      post_job(desc);
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.num_bags = 0;
      post_job(desc);
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.num_indices = 32'h0100_0000;
      post_job(desc);
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.out_addr = desc.out_addr + 8;
      post_job(desc);
      build_job(0, 1, MODE_SUM, 1'b1, 1'b0, 1'b0, lens, rows, desc);
      desc.index_addr = desc.index_addr + 4;
      post_job(desc);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.out_addr = 64'(WIN0_BASE + WIN0_SIZE - 48'd64);
      post_job(desc);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.num_indices = 2;
      post_job(desc);
      check_all();

      // Descriptor read error
      ring_line = q_ring[0] + 48'(64 * q_tail[0]);
      mem.add_read_error(ring_line, 64, AXI_RESP_DECERR);
      emp_model_set_read_error(64'(ring_line), 64, AXI_RESP_DECERR);
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);

      // Offsets that go backwards in the third bag, out-of-bounds index in the second
      lens = '{2, 3, 1, 2};
      rows = '{1, 2, 3, 64, 5, 6, 7, 8};
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b1, lens, rows, desc);
      post_job(desc);
      rows = '{1, 2, 3, 4, 5, 6, 7, 8};
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      data.delete();
      push32(data, 32'd1);
      push32(data, 32'd3);
      mem_write_bytes(48'(desc.offset_addr) + 48'd8, data);
      post_job(desc);

      // Array read error on the index line of the second bag
      build_job(0, 1, MODE_SUM, 1'b0, 1'b1, 1'b0, lens, rows, desc);
      mem.add_read_error(48'(desc.index_addr) + 48'd8, 4, AXI_RESP_SLVERR);
      emp_model_set_read_error(desc.index_addr + 8, 4, AXI_RESP_SLVERR);
      post_job(desc);

      // A clean job on a second queue of the same domain, and a last good job
      lens = '{2, 3, 1};
      rows = '{1, 2, 3, 4, 5, 6};
      build_job(1, 1, MODE_MEAN, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      check_all();
    endtask

    // More error completions than the log holds, then CLEAR
    task test_log_overflow();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      setup_domain(0);
      setup_slot(0, 0, 64, 64, 32, FMT_BF16);
      setup_queue(0, 0, 5, 1'b1);
      lens = '{2, 1};
      rows = '{1, 2, 3};
      for (int j = 0; j < LOG_DEPTH + 4; j++) begin
        build_job(0, 3, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        post_job(desc);
      end
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      wait_idle();
      check_registers();
      apb_write(REG_LOG_CTRL, 32'd1 << LOG_CTRL_CLEAR_BIT, USER);
      compare_reg(REG_LOG_STATUS, "LOG_STATUS after CLEAR");
      check_all();
    endtask

    // SLVERR on the third beat of a four-beat row
    task test_rowerr();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] bad_row;
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 128, 256, 128, FMT_BF16);
      setup_slot(1, 0, 128, 256, 128, FMT_BF16);
      setup_queue(0, 0, 3);
      setup_queue(1, 1, 3);
      bad_row = row_addr(0, 0, 77);
      mem.add_beat_error(bad_row, 2, AXI_RESP_SLVERR);
      emp_model_set_read_error(64'(bad_row) + 128, 64, AXI_RESP_SLVERR);

      for (int j = 0; j < 3; j++) begin
        lens = '{4, 4, 8, 4, 4};
        rows.delete();
        for (int i = 0; i < 24; i++) rows.push_back(i == 13 && j == 1 ? 77 : i + 3 * j);
        build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        post_job(desc);
        rows.delete();
        for (int i = 0; i < 24; i++) rows.push_back(urand(128));
        build_job(1, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        post_job(desc);
      end
      check_all();
    endtask

    // Reset in mid-traffic, an access in the first cycle after reset, then a clean job
    task test_reset();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [31:0] value;
      logic err;
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 100, 256, 128, FMT_BF16);
      setup_slot(1, 0, 100, 128, 32, FMT_FP32);
      setup_queue(0, 0, 3);
      setup_queue(1, 1, 3);
      setup_queue(2, 1, 3);
      for (int j = 0; j < 5; j++)
        for (int q = 0; q < 3; q++) begin
          lens.delete();
          rows.delete();
          for (int b = 0; b < 6; b++) begin
            lens.push_back(urange(4, 16));
            for (int i = 0; i < int'(lens[b]); i++) rows.push_back(urand(100));
          end
          build_job(q, 0, urand(4), 1'b0, 1'b0, 1'b0, lens, rows, desc);
          post_job(desc, j == 4);
        end

      // Wait until reads and writes are both in flight
      for (int waits = 0; mem.w_beats < 8 || mem.rd_outstanding < 4; waits++) begin
        if (waits > 200000) $fatal(1, "tb: no traffic to reset into");
        @(posedge vif.clk);
      end
      @(posedge vif.clk);
      #3;
      vif.rst_n = 1'b0;
      emp_model_reset();
      tb_state_reset();
      mem.clear_errors();
      repeat (4) @(posedge vif.clk);

      // The memory keeps what was written before the reset
      model_sync_memory();
      apb_write(dreg(0, DREG_WEIGHT), 32'd5, PRIV, 4'hF, 1'b1, 1'b1);
      read_reg(REG_ID, value);
      if (value != ID_VALUE) $fatal(1, "tb: ID reads %h after reset", value);
      compare_reg(dreg(0, DREG_WEIGHT), "WEIGHT after reset");
      for (int q = 0; q < 3; q++) begin
        compare_reg(qreg(q, QREG_STATUS), "STATUS after reset");
        compare_reg(qreg(q, QREG_CPL_COUNT), "CPL_COUNT after reset");
        compare_reg(qreg(q, QREG_CTRL), "CTRL after reset");
      end
      compare_reg(REG_LOG_STATUS, "LOG_STATUS after reset");
      if (vif.irq !== '0) $fatal(1, "tb: irq %h after reset", vif.irq);

      // Clean job after reset
      setup_domain(1);
      setup_slot(1, 2, 100, 128, 32, FMT_FP32);
      setup_queue(4, 1, 2);
      lens = '{3, 1, 0, 6};
      rows = '{5, 6, 7, 8, 9, 10, 11, 12, 13, 14};
      build_job(4, 2, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      check_all();
    endtask

    // Read-bus utilization: BF16, dimension 128, sum, bags of 32 over 2**20 rows
    task test_util();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int unsigned table_rows;
      int unsigned jobs_per_queue;
      logic [47:0] base;
      logic [47:0] a;
      logic [LINE_BITS-1:0] line;
      longint unsigned total_beats;
      longint unsigned beats0;
      longint unsigned cycle0;
      longint unsigned beats1;
      longint unsigned cycle1;
      real utilization;
      table_rows = 1 << 20;
      jobs_per_queue = 6;
      base = 48'h0040_0000_0000;
      mem.set_backpressure(1'b0);
      mem.set_latency(150, 250);
      mem.set_pattern(1'b1, base, 49'(table_rows) * 256);
      for (int d = 0; d < 2; d++) begin
        setup_domain(d);
        setup_slot(d, 0, table_rows, 256, 128, FMT_BF16, 1'b0, 1'b0, base);
        setup_queue(d, d, 4);
      end

      // The model gets exactly the rows that are used
      for (int j = 0; j < int'(jobs_per_queue); j++) begin
        for (int q = 0; q < 2; q++) begin
          lens.delete();
          rows.delete();
          for (int b = 0; b < 64; b++) begin
            lens.push_back(32);
            for (int i = 0; i < 32; i++) rows.push_back(urand(table_rows));
          end
          foreach (rows[i]) begin
            for (int k = 0; k < 4; k++) begin
              a = base + 48'(rows[i]) * 256 + 48'(64 * k);
              line = mem.pattern_line(a);
              for (int w = 0; w < 8; w++) emp_model_mem_write(64'(a) + 64'(8 * w), line[64*w+:64]);
            end
          end
          build_job(q, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
          post_job(desc, 1'b0);
        end
      end
      total_beats = 2 * jobs_per_queue * 64 * 32 * 4;
      ring_doorbell(0);
      ring_doorbell(1);

      // Steady window from 10% to 90% of the row beats
      while (mem.r_beats < total_beats / 10) @(posedge vif.clk);
      beats0 = mem.r_beats;
      cycle0 = vif.cycle;
      while (mem.r_beats < total_beats * 9 / 10) @(posedge vif.clk);
      beats1 = mem.r_beats;
      cycle1 = vif.cycle;
      utilization = 100.0 * real'(beats1 - beats0) / real'(cycle1 - cycle0);
      $display("read-bus utilization: %.1f%%", utilization);
      check_all();
      if (utilization < 90.0) $fatal(1, "tb: read-bus utilization %.1f%% is below 90%%", utilization);
    endtask

    // Abort of a queue with four jobs started and a fifth descriptor posted, while a queue of
    // another domain keeps running
    task test_abort();
      desc_t jobs[$];
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int unsigned bag_counts [5] = '{2, 6, 4, 12, 3};
      int unsigned bag_lens [5] = '{4, 8, 8, 16, 4};
      int unsigned job_modes [5] = '{MODE_SUM, MODE_MEAN, MODE_WSUM, MODE_MAX, MODE_SUM};
      int watch_rows [SLOTS_PER_DOMAIN];
      int watch_desc;
      int q;
      int d;
      int other_q;
      int other_d;
      int waits;
      logic [31:0] head;
      int unsigned started;
      int unsigned aborted;
      q = 3;
      d = 2;
      other_q = 6;
      other_d = 5;
      setup_domain(d);
      setup_domain(other_d, 2);
      for (int s = 0; s < SLOTS_PER_DOMAIN; s++) setup_slot(d, s, 512, 256, 128, FMT_BF16);
      setup_slot(other_d, 0, 100, 128, 32, FMT_FP32);
      setup_slot(other_d, 1, 100, 256, 128, FMT_BF16);
      setup_slot(other_d, 2, 100, 72, 64, FMT_INT8);
      setup_queue(q, d, 4);
      setup_queue(other_q, other_d, 4);
      apb_write(qreg(q, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      mem.write_log = 1'b1;

      // Every read of the aborting domain waits long. Rows of job 1 trickle in, so it is still
      // accumulating when job 3 starts, and rows of job 2 stay in flight.
      mem.add_latency_region(table_base(d, 1), 49'(TABLE_SLOT_SPAN), 1000, 6000);
      mem.add_latency_region(table_base(d, 2), 49'(TABLE_SLOT_SPAN), 3000, 6000);
      mem.add_latency_region(WIN0_BASE + 48'(d) * WIN0_SIZE, 49'(WIN0_SIZE), 1000, 1600);
      mem.add_latency_region(table_base(d, 0), 49'(TABLE_DOMAIN_SPAN), 1000, 1600);
      for (int s = 0; s < SLOTS_PER_DOMAIN; s++) watch_rows[s] = mem.watch_reads(table_base(d, s), 512 * 256);
      watch_desc = mem.watch_reads(q_ring[q] + 48'(64 * 4), 64);

      // Job k reads slot k, so its row reads can be told apart
      for (int j = 0; j < 5; j++) begin
        lens.delete();
        rows.delete();
        for (int b = 0; b < int'(bag_counts[j]); b++) begin
          lens.push_back(bag_lens[j]);
          for (int i = 0; i < int'(bag_lens[j]); i++) rows.push_back(urand(512));
        end
        build_job(q, j % SLOTS_PER_DOMAIN, job_modes[j], 1'b0, 1'b0, 1'b0, lens, rows, desc);
        save_job(desc);
        jobs.push_back(desc);
      end
      save_region(q_cpl[q], 16 << q_log2[q]);
      mem.add_write_latency_region(48'(jobs[0].out_addr) & ~48'd63, 49'(out_bytes_of(jobs[0]) + 64), 20000, 20000);

      for (int j = 0; j < 6; j++) begin
        random_job(other_q, urand(3), desc, 8, 16);
        post_job(desc);
      end
      for (int j = 0; j < 4; j++) post_job(jobs[j]);
      post_job(jobs[4], 1'b0);
      ring_doorbell_raw(q);

      // Job 0 waiting for write responses, job 1 part way through its rows, jobs 2 and 3 with
      // row reads in flight, descriptor 4 fetched
      for (waits = 0; waits < 60000; waits++) begin
        if (mem.wr_out_q[q] > 0 && mem.ar_watch_beats[watch_rows[1]] > 0 && mem.ar_watch_out[watch_rows[1]] > 0 &&
            mem.ar_watch_out[watch_rows[2]] > 0 && mem.ar_watch_out[watch_rows[3]] > 0 &&
            mem.ar_watch_hits[watch_desc] > 0 && mem.ar_watch_out[watch_desc] == 0)
          break;
        @(posedge vif.clk);
      end
      read_reg(qreg(q, QREG_HEAD), head);
      $display("tb: abort at cycle %0d: HEAD %0d, writes awaiting response %0d, row reads in flight %0d %0d %0d %0d, row beats back %0d %0d %0d %0d, descriptor 4 reads %0d", vif.cycle, head, mem.wr_out_q[q], mem.ar_watch_out[watch_rows[0]], mem.ar_watch_out[watch_rows[1]],
               mem.ar_watch_out[watch_rows[2]], mem.ar_watch_out[watch_rows[3]], mem.ar_watch_beats[watch_rows[0]],
               mem.ar_watch_beats[watch_rows[1]], mem.ar_watch_beats[watch_rows[2]], mem.ar_watch_beats[watch_rows[3]],
               mem.ar_watch_hits[watch_desc]);
      if (head != 4) $fatal(1, "tb: HEAD %0d before the abort, four jobs were to be started", head);
      if (waits >= 60000) $fatal(1, "tb: queue %0d did not reach the state to abort in", q);

      // More work for the other queue while the abort drains
      for (int j = 0; j < 6; j++) begin
        random_job(other_q, urand(3), desc, 8, 16);
        post_job(desc);
      end
      abort_queue(q, 100000);
      quiet_snapshot(q);
      wait_idle();
      wait_cycles(3000);
      quiet_check(q);

      started = 4;
      check_record_writes(q, 0, started);
      check_abort_records(q, jobs, started, aborted);
      check_abort_log(q, jobs, started);
      check_abort_registers(q, started, 0, aborted);
      $display("tb: %0d of %0d started jobs aborted", aborted, started);

      reenable_and_run(q, 0, started, jobs);
      check_all();
    endtask

    // Abort of a queue running a single long job
    task test_abort_one();
      desc_t jobs[$];
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int watch_rows;
      int unsigned aborted;
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 512, 256, 128, FMT_BF16);
      setup_slot(1, 0, 100, 128, 32, FMT_FP32);
      setup_queue(0, 0, 3);
      setup_queue(1, 1, 3);
      apb_write(qreg(0, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      mem.write_log = 1'b1;
      mem.add_latency_region(WIN0_BASE, 49'(WIN0_SIZE), 800, 1400);
      mem.add_latency_region(table_base(0, 0), 49'(TABLE_DOMAIN_SPAN), 800, 1400);
      watch_rows = mem.watch_reads(table_base(0, 0), 512 * 256);
      for (int b = 0; b < 16; b++) begin
        lens.push_back(16);
        for (int i = 0; i < 16; i++) rows.push_back(urand(512));
      end
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b1, lens, rows, desc);
      save_job(desc);
      save_region(q_cpl[0], 16 << q_log2[0]);
      jobs.push_back(desc);
      for (int j = 0; j < 3; j++) begin
        random_job(1, 0, desc, 8, 16);
        post_job(desc);
      end
      post_job(jobs[0]);
      for (int waits = 0; mem.ar_watch_hits[watch_rows] < 16; waits++) begin
        if (waits > 60000) $fatal(1, "tb: no row reads to abort");
        @(posedge vif.clk);
      end
      quiet_snapshot(0);
      abort_queue(0, 100000);
      quiet_snapshot(0);
      wait_idle();
      wait_cycles(2000);
      quiet_check(0);
      check_record_writes(0, 0, 1);
      check_abort_records(0, jobs, 1, aborted);
      check_abort_log(0, jobs, 1);
      check_abort_registers(0, 1, 0, aborted);
      reenable_and_run(0, 0, 1, jobs);
      check_all();
    endtask

    // Abort of an enabled idle queue, ABORT on an inactive queue, ENABLE with ABORT as an enable
    task test_abort_idle();
      desc_t jobs[$];
      int unsigned aborted;
      setup_domain(0);
      setup_slot(0, 0, 64, 256, 128, FMT_BF16);
      setup_queue(0, 0, 3);
      apb_write(qreg(0, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      save_region(q_cpl[0], 16 << q_log2[0]);
      wait_cycles(200);
      quiet_snapshot(0);
      abort_queue(0, 2000);
      quiet_check(0);
      if (mem.ar_count_dom[0] != 0 || mem.aw_count_q[0] != 0) $fatal(1, "tb: idle queue made AXI traffic");
      check_abort_records(0, jobs, 0, aborted);
      check_abort_registers(0, 0, 0, 0);

      // ABORT on an inactive queue changes nothing
      apb_write(qreg(0, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      wait_cycles(500);
      quiet_check(0);
      if (vif.irq[0]) $fatal(1, "tb: ABORT on an inactive queue raised ABORT_DONE");
      compare_reg(qreg(0, QREG_IRQ_STATUS), "IRQ_STATUS after ABORT on an inactive queue");
      compare_reg(qreg(0, QREG_STATUS), "STATUS after ABORT on an inactive queue");
      compare_reg(qreg(0, QREG_CTRL), "CTRL after ABORT on an inactive queue");
      if (expect_bytes("completion ring", q_cpl[0], 16 << q_log2[0], 1'b0) != 0)
        $fatal(1, "tb: idle queue wrote its completion ring");

      // ENABLE together with ABORT on an inactive queue enables it
      apb_write(qreg(0, QREG_CTRL), (32'd1 << QCTRL_ENABLE_BIT) | (32'd1 << QCTRL_ABORT_BIT));
      compare_reg(qreg(0, QREG_CTRL), "CTRL after ENABLE with ABORT");
      apb_write(qreg(0, QREG_CTRL), 32'd0);
      reenable_and_run(0, 0, 0, jobs);
      check_all();
    endtask

    // Faults are taken in position order whatever order memory answers in
    task test_fault_order();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] bad_row;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] bag;
      logic [63:0] m_cookie;
      logic [31:0] m_status;
      logic [31:0] m_bag;
      int unsigned slot;
      int unsigned seed_base;
      int error_beats;
      longint r;
      logic [47:0] bad_line;
      logic [7:0] expect_code [3] = '{CODE_ROW_READ, CODE_INDEX_OOB, CODE_INDEX_OOB};
      int unsigned expect_bag [3] = '{2, 3, 3};
      setup_domain(0);
      setup_slot(0, 0, 256, 256, 128, FMT_BF16);
      setup_queue(0, 0, 6, 1'b1);
      bad_row = row_addr(0, 0, 77);
      mem.add_read_error(bad_row + 128, 64, AXI_RESP_SLVERR);
      emp_model_set_read_error(64'(bad_row) + 128, 64, AXI_RESP_SLVERR);
      seed_base = $urandom;

      for (int c = 0; c < 3; c++) begin
        for (int setting = 0; setting < 5; setting++) begin
          for (int k = 0; k < 3; k++) begin
            void'($urandom(seed_base + 100 * c + 10 * setting + k));
            mem.clear_latency_regions();
            case (setting)
              0: begin
                mem.set_backpressure(1'b1);
                mem.set_latency(20, 120);
              end
              // Rows late, arrays early
              1: begin
                mem.set_backpressure(1'b0);
                mem.set_latency(10, 40);
                mem.add_latency_region(table_base(0, 0), 49'(TABLE_SLOT_SPAN), 1500, 2500);
              end
              // Arrays late, rows early
              2: begin
                mem.set_backpressure(1'b0);
                mem.set_latency(10, 40);
                mem.add_latency_region(WIN0_BASE, 49'(WIN0_SIZE), 1500, 2500);
              end
              3: begin
                mem.set_backpressure(1'b1);
                mem.set_latency(10, 3000);
              end
              // Only the failing row late
              default: begin
                mem.set_backpressure(1'b1);
                mem.set_latency(20, 120);
                mem.add_latency_region(bad_row, 256, 4000, 4000);
              end
            endcase

            // Case 0: SLVERR row in bag 2, index equal to the row count in bag 3.
            // Case 1: index out of bounds in bag 3, SLVERR row in bag 4.
            // Case 2: index out of bounds in bag 3, SLVERR on an index line holding only bag 4.
            lens = '{16, 16, 16, 16, 16, 16};
            rows.delete();
            for (int i = 0; i < 96; i++) begin
              r = urand(255);
              rows.push_back(r >= 77 ? r + 1 : r);
            end
            if (c == 0) begin
              rows[2*16+5] = 77;
              rows[3*16+3] = 256;
            end else begin
              rows[3*16+9] = 256 + 1000;
              if (c == 1) rows[4*16+2] = 77;
            end
            build_job(0, 0, MODE_SUM, 1'b1, 1'b0, 1'b0, lens, rows, desc);
            if (c == 2) begin
              bad_line = (48'(desc.index_addr) + 48'(8 * (4 * 16 + 8))) & ~48'd63;
              mem.add_read_error(bad_line, 64, AXI_RESP_SLVERR);
              emp_model_set_read_error(64'(bad_line), 64, AXI_RESP_SLVERR);
            end
            slot = q_tail[0];
            error_beats = mem.rd_error_beats;
            post_job(desc);
            wait_idle();
            tb_record(0, slot, cookie, status, bag);
            model_record(0, slot, m_cookie, m_status, m_bag);
            $display("tb: case %0d setting %0d seed %0d: code %h bag %0d, model code %h bag %0d, %0d error beats read",
                     c, setting, seed_base + 100 * c + 10 * setting + k, status[7:0], bag, m_status[7:0], m_bag,
                     mem.rd_error_beats - error_beats);
            if (m_status[7:0] != expect_code[c] || m_bag != expect_bag[c])
              $fatal(1, "tb: model gives code %h bag %0d for case %0d", m_status[7:0], m_bag, c);
            if (cookie !== m_cookie || status !== m_status || bag !== m_bag)
              $fatal(1, "tb: case %0d setting %0d record %h %h %h, model %h %h %h", c, setting, cookie, status, bag,
                     m_cookie, m_status, m_bag);
            check_log();
          end
        end
      end
      check_all();
    endtask

    // Completion records and CPL_COUNT in ring order while a later short job finishes first
    task test_cpl_order();
      desc_t job_a;
      desc_t bad;
      desc_t job_c;
      int unsigned lens[$];
      longint rows[$];
      logic [31:0] count;
      logic [31:0] count0;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] bag;
      logic [63:0] m_cookie;
      logic [31:0] m_status;
      logic [31:0] m_bag;
      int unsigned first;
      int log_start;
      int polls;
      int record_log [3];
      int found;
      bit present [3];
      logic [47:0] ring_lo;
      logic [47:0] ring_hi;
      logic [47:0] lo;
      logic [47:0] hi;
      setup_domain(0);
      setup_slot(0, 0, 512, 256, 64, FMT_FP32);
      setup_slot(0, 1, 64, 64, 32, FMT_BF16);
      setup_queue(0, 0, 4);
      mem.write_log = 1'b1;
      ring_lo = q_cpl[0];
      ring_hi = q_cpl[0] + 48'(16 << q_log2[0]);

      for (int round = 0; round < 6; round++) begin
        mem.clear_latency_regions();
        mem.set_backpressure(round % 3 != 2);
        lens.delete();
        rows.delete();
        for (int b = 0; b < 12; b++) begin
          lens.push_back(16);
          for (int i = 0; i < 16; i++) rows.push_back(urand(512));
        end
        build_job(0, 0, round % 4, 1'b0, 1'b0, round % 2, lens, rows, job_a);
        lens = '{2, 1};
        rows = '{1, 2, 3};
        build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, bad);
        case (round % 4)
          0: bad.out_addr = bad.out_addr + 8;
          1: bad.slot = 2;
          2: bad.num_bags = 0;
          default: bad.rsvd0 = 32'd1;
        endcase
        lens = '{1};
        rows = '{5};
        build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, job_c);
        mem.add_write_latency_region(48'(job_a.out_addr) & ~48'd63, 49'(out_bytes_of(job_a) + 64), 3000, 4000);

        read_reg(qreg(0, QREG_CPL_COUNT), count0);
        first = q_tail[0];
        log_start = mem.wlog_id.size();
        post_job(job_a, 1'b0);
        post_job(bad, 1'b0);
        post_job(job_c);

        // Poll the count and the ring
        polls = 0;
        do begin
          wait_cycles(3);
          read_reg(qreg(0, QREG_CPL_COUNT), count);
          for (int k = 0; k < 3; k++) begin
            tb_record(0, (first + k) % (1 << q_log2[0]), cookie, status, bag);
            model_record(0, (first + k) % (1 << q_log2[0]), m_cookie, m_status, m_bag);
            present[k] = cookie === m_cookie && status === m_status && bag === m_bag;
          end
          for (int k = 0; k < int'(count - count0) && k < 3; k++)
            if (!present[k])
              $fatal(1, "tb: round %0d CPL_COUNT counts %0d records, slot %0d not written", round, count - count0,
                     first + k);
          for (int k = 1; k < 3; k++)
            if (present[k] && !present[k-1])
              $fatal(1, "tb: round %0d record of slot %0d written before slot %0d", round, first + k, first + k - 1);
          polls++;
          if (polls > 20000) $fatal(1, "tb: round %0d CPL_COUNT stays at %0d", round, count - count0);
        end while (count - count0 < 3);
        if (count - count0 != 3) $fatal(1, "tb: round %0d CPL_COUNT moved by %0d for 3 records", round, count - count0);

        // Record writes in ring order, each after every response of its job
        found = 0;
        for (int i = log_start; i < mem.wlog_id.size(); i++) begin
          if (mem.wlog_id[i] != 0 || {1'b0, mem.wlog_addr[i]} < {1'b0, ring_lo} || mem.wlog_addr[i] >= ring_hi)
            continue;
          if (found < 3) record_log[found] = i;
          found++;
        end
        if (found != 3) $fatal(1, "tb: round %0d has %0d completion record writes", round, found);
        for (int k = 0; k < 3; k++)
          if (mem.wlog_addr[record_log[k]] != ((q_cpl[0] + 48'(16 * ((first + k) % (1 << q_log2[0])))) & ~48'd63))
            $fatal(1, "tb: round %0d record write %0d to %h", round, k, mem.wlog_addr[record_log[k]]);
        for (int k = 0; k < 3; k += 2) begin
          lo = (k == 0 ? 48'(job_a.out_addr) : 48'(job_c.out_addr)) & ~48'd63;
          hi = k == 0 ? 48'(job_a.out_addr) + 48'(out_bytes_of(job_a)) :
                        48'(job_c.out_addr) + 48'(out_bytes_of(job_c));
          for (int i = log_start; i < mem.wlog_id.size(); i++) begin
            if (mem.wlog_addr[i] < lo || mem.wlog_addr[i] >= hi) continue;
            if (mem.wlog_b_cycle[i] == 0 || mem.wlog_b_cycle[i] >= mem.wlog_aw_cycle[record_log[k]])
              $fatal(1, "tb: round %0d record %0d issued at cycle %0d, output write %h answered at %0d", round, k,
                     mem.wlog_aw_cycle[record_log[k]], mem.wlog_addr[i], mem.wlog_b_cycle[i]);
          end
        end
        $display("tb: round %0d records issued at cycles %0d %0d %0d, %0d polls", round,
                 mem.wlog_aw_cycle[record_log[0]], mem.wlog_aw_cycle[record_log[1]], mem.wlog_aw_cycle[record_log[2]],
                 polls);
      end
      check_all();
    endtask

    // Shared read port between saturating domains

    longint row_pool [NUM_DOMAINS][$];

    function void make_pool(input int d, input int unsigned size);
      row_pool[d].delete();
      for (int unsigned i = 0; i < size; i++) row_pool[d].push_back(longint'(urand(slots[d][0].rows)));
    endfunction

    // Sum job on slot 0 with rows from the pool; every other position out of bounds when asked
    task pooled_job(input int q, input int unsigned num_bags, input int unsigned bag_len, input bit half_oob,
                    input bit to_model, output desc_t desc);
      int unsigned lens[$];
      longint rows[$];
      longint r;
      int d;
      d = q_domain[q];
      for (int unsigned b = 0; b < num_bags; b++) begin
        lens.push_back(bag_len);
        for (int unsigned i = 0; i < bag_len; i++) begin
          if (half_oob && i % 2 == 1) begin
            rows.push_back(longint'(slots[d][0].rows) + urand(1000));
          end else begin
            r = row_pool[d][urand(row_pool[d].size())];
            rows.push_back(r);
            if (to_model) model_take_pattern(row_addr(d, 0, r), row_bytes(slots[d][0].fmt, slots[d][0].dim));
          end
        end
      end
      build_job(q, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
    endtask

    // Read bytes of two domains over a window after warm-up, as a share of domain a
    task measure_split(input int warmup, input int window, input int da, input int db, output real share);
      longint unsigned a0;
      longint unsigned b0;
      longint unsigned a;
      longint unsigned b;
      wait_cycles(warmup);
      a0 = mem.ar_bytes_dom[da];
      b0 = mem.ar_bytes_dom[db];
      wait_cycles(window);
      a = mem.ar_bytes_dom[da] - a0;
      b = mem.ar_bytes_dom[db] - b0;
      share = 100.0 * real'(a) / real'(a + b);
      $display("read bytes over %0d cycles: domain %0d %0d (%.2f%%), domain %0d %0d (%.2f%%), read bus %.1f%% busy",
               window, da, a, share, db, b, 100.0 - share, 100.0 * real'(a + b) / 64.0 / real'(window));
    endtask

    // Reservations and maximums of a domain as the block holds them, for the log line
    task quota_text(input int d, output string text);
      logic [31:0] tag_rsv;
      logic [31:0] line_rsv;
      logic [31:0] tag_max;
      logic [31:0] line_max;
      read_reg(dreg(d, DREG_TAG_RSV), tag_rsv);
      read_reg(dreg(d, DREG_LINE_RSV), line_rsv);
      read_reg(dreg(d, DREG_TAG_MAX), tag_max);
      read_reg(dreg(d, DREG_LINE_MAX), line_max);
      text = $sformatf("TAG_RSV %0d, LINE_RSV %0d, TAG_MAX %0d, LINE_MAX %0d", tag_rsv, line_rsv, tag_max, line_max);
    endtask

    // The split means something only if the domain still had descriptors waiting
    task check_backlog(input int queues[$], input string who);
      logic [31:0] head;
      bit waiting;
      waiting = 1'b0;
      foreach (queues[i]) begin
        read_reg(qreg(queues[i], QREG_HEAD), head);
        if (head != q_tail[queues[i]]) waiting = 1'b1;
      end
      if (!waiting) $fatal(1, "tb: %s ran out of posted jobs inside the window", who);
    endtask

    // Two saturating domains weighted 3:1; mixed gives the light domain 33-line rows
    task test_fairness(input bit mixed);
      desc_t desc;
      logic [47:0] base;
      real share;
      int queues[$];
      int unsigned heavy_jobs;
      int unsigned light_jobs;
      heavy_jobs = 48;
      light_jobs = 20;
      base = 48'h0040_0000_0000;
      mem.set_backpressure(1'b0);
      mem.set_latency(150, 250);
      mem.set_pattern(1'b1, base, 49'h1_0000_0000);
      setup_domain(0, 3);
      setup_domain(1, 1);
      setup_slot(0, 0, 1 << 20, 256, 128, FMT_BF16, 1'b0, 1'b0, base);
      if (mixed) setup_slot(1, 0, 1 << 20, 2052, 512, FMT_FP32, 1'b0, 1'b0, base + 48'h1000_0000);
      else setup_slot(1, 0, 1 << 20, 256, 128, FMT_BF16, 1'b0, 1'b0, base);
      for (int d = 0; d < 2; d++) begin
        apb_write(dreg(d, DREG_TAG_RSV), 32'd8);
        apb_write(dreg(d, DREG_LINE_RSV), 32'd32);
      end
      setup_queue(0, 0, 7);
      setup_queue(1, 0, 7);
      setup_queue(2, 1, 7);
      setup_queue(3, 1, 7);
      make_pool(0, 4096);
      make_pool(1, mixed ? 1024 : 4096);
      for (int j = 0; j < int'(heavy_jobs); j++) begin
        for (int q = 0; q < 2; q++) begin
          pooled_job(q, 16, 32, 1'b0, 1'b1, desc);
          post_job(desc, 1'b0);
        end
        if (j < int'(light_jobs)) begin
          for (int q = 2; q < 4; q++) begin
            pooled_job(q, 16, mixed ? 4 : 32, 1'b0, 1'b1, desc);
            post_job(desc, 1'b0);
          end
        end
      end
      for (int q = 0; q < 4; q++) ring_doorbell(q);

      measure_split(20000, 200000, 0, 1, share);
      queues = '{0, 1};
      check_backlog(queues, "domain 0");
      queues = '{2, 3};
      check_backlog(queues, "domain 1");
      check_all();
      $display("fairness with %0d-line rows against %0d-line rows: weight 3 domain %.2f%%, weight 1 domain %.2f%% of read bytes",
               4, mixed ? 33 : 4, share, 100.0 - share);
      if (share < 72.0 || share > 78.0) $fatal(1, "tb: weight 3 domain got %.2f%% of read bytes, not 75 +- 3", share);
    endtask

    // A victim with half the weight against an aggressor with slow 33-line rows, half out of bounds.
    // The aggressor reads zero rows for its out-of-bounds indices and is aborted after the window,
    // so its outputs are not checked. Without victim_reserves every quota register keeps its reset
    // value.
    task test_isolation(input bit victim_reserves = 1'b1, input int warmup = 20000, input int window = 200000);
      desc_t desc;
      logic [47:0] base;
      logic [47:0] aggressor_table;
      logic [31:0] value;
      logic [31:0] info;
      real share;
      int queues[$];
      int count;
      string victim_quota;
      string aggressor_quota;
      base = 48'h0040_0000_0000;
      aggressor_table = base + 48'h1000_0000;
      mem.set_backpressure(1'b0);
      mem.set_latency(150, 250);
      mem.set_pattern(1'b1, base, 49'h1_0000_0000);
      setup_domain(0, 1);
      setup_domain(1, 2);
      setup_slot(0, 0, 1 << 20, 256, 128, FMT_BF16, 1'b0, 1'b0, base);
      setup_slot(1, 0, 1 << 20, 2052, 512, FMT_FP32, 1'b0, 1'b0, aggressor_table);

      // The victim reserves what a 250-cycle latency window needs at the full read rate
      if (victim_reserves) begin
        apb_write(dreg(0, DREG_TAG_RSV), 32'd64);
        apb_write(dreg(0, DREG_LINE_RSV), 32'd256);
      end
      quota_text(0, victim_quota);
      quota_text(1, aggressor_quota);
      mem.add_latency_region(aggressor_table, 49'(2052) << 20, 2000, 2000);
      mem.add_latency_region(WIN0_BASE + WIN0_SIZE, 49'(WIN0_SIZE), 2000, 2000);
      setup_queue(0, 0, 7);
      setup_queue(1, 0, 7);
      setup_queue(2, 1, 6, 1'b0);
      setup_queue(3, 1, 6, 1'b0);
      apb_write(qreg(2, QREG_IRQ_ENABLE), 32'd0, USER);
      apb_write(qreg(3, QREG_IRQ_ENABLE), 32'd0, USER);
      make_pool(0, 4096);
      make_pool(1, 4096);
      for (int j = 0; j < 60; j++) begin
        for (int q = 0; q < 2; q++) begin
          pooled_job(q, 16, 32, 1'b0, 1'b1, desc);
          post_job(desc, 1'b0);
        end
        if (j < 16) begin
          for (int q = 2; q < 4; q++) begin
            pooled_job(q, 16, 16, 1'b1, 1'b0, desc);
            post_job(desc, 1'b0);
          end
        end
      end
      ring_doorbell(0);
      ring_doorbell(1);
      ring_doorbell_raw(2);
      ring_doorbell_raw(3);

      measure_split(warmup, window, 0, 1, share);
      queues = '{0, 1};
      check_backlog(queues, "the victim");
      queues = '{2, 3};
      check_backlog(queues, "the aggressor");

      // The aggressor leaves by abort; the model never ran its jobs
      q_used[2] = 1'b0;
      q_used[3] = 1'b0;
      apb_write_raw(qreg(2, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      apb_write_raw(qreg(3, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      for (int q = 2; q < 4; q++) begin
        for (int waits = 0; ; waits++) begin
          read_reg(qreg(q, QREG_STATUS), value);
          if (value == 0) break;
          if (waits > 2000) $fatal(1, "tb: aggressor queue %0d STATUS %h long after ABORT", q, value);
          wait_cycles(50);
        end
      end
      wait_idle();
      model_take_region(WIN0_BASE + WIN0_SIZE, longint'(alloc_ptr[1] - (WIN0_BASE + WIN0_SIZE)));
      read_reg(REG_LOG_STATUS, value);
      count = int'(value[4:0]);
      for (int i = 0; i < count; i++) begin
        read_reg(REG_LOG_INFO, info);
        if (info[7:0] != CODE_ABORTED || (info[11:8] != 2 && info[11:8] != 3))
          $fatal(1, "tb: log entry %h, only ABORTED entries of the aggressor were expected", info);
        apb_write(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER);
      end
      check_all();
      $display("%s: victim %s, aggressor %s, %0d cycles after %0d: victim %.2f%%, aggressor %.2f%% of read bytes",
               test_name, victim_quota, aggressor_quota, window, warmup, share, 100.0 - share);
      if (share < 45.0) $fatal(1, "tb: victim kept %.2f%% of read bytes, below 45%%", share);
    endtask

    `include "emp_tests_stress.svh"
    `include "emp_tests_cache.svh"
    `include "emp_tests_long.svh"
    `include "emp_tests_rules.svh"
    `include "emp_tests_abort.svh"
    `include "emp_tests_ports.svh"
    `include "emp_tests_update.svh"
    `include "emp_tests_faults.svh"
    `include "emp_tests_quota.svh"
    `include "emp_tests_abort_stop.svh"
    `include "emp_tests_abort_faults.svh"

    // Test selection and the first reset
    task run();
      int unsigned seed;

      // Reset starts with a falling edge, because an asynchronous reset that is low from time 0
      // gives the simulator no event and the flops keep their random initial values
      vif.rst_n = 1'b1;
      #1;
      vif.rst_n = 1'b0;
      vif.apb_psel = 1'b0;
      vif.apb_penable = 1'b0;
      vif.apb_pwrite = 1'b0;
      vif.apb_paddr = '0;
      vif.apb_pwdata = '0;
      vif.apb_pstrb = '0;
      vif.apb_pprot = '0;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "bf16_sum";
      update_test = test_name.substr(0, 3) == "upd_";
      seed = 1;
      void'($value$plusargs("SEED=%d", seed));
      for (int i = 0; i < test_name.len(); i++) seed = seed * 31 + int'(test_name[i]);
      void'($urandom(seed));
      mem.trace = $test$plusargs("TRACE");
      void'($value$plusargs("PRINT_LIMIT=%d", mem.print_limit));

      emp_model_reset();
      tb_state_reset();
      repeat (10) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (3) @(negedge vif.clk);

      case (test_name)
        "bf16_sum", "init_states": test_bf16_sum();
        "multi":      test_multi();
        "dims":       test_dims();
        "empty_one":  test_empty_one();
        "bag_one":    test_bag_one();
        "oob_zero":   test_oob_zero();
        "stride72":   test_stride72();
        "negzero":    test_negzero();
        "malformed":  test_malformed();
        "log_overflow": test_log_overflow();
        "rowerr":     test_rowerr();
        "reset":      test_reset();
        "util":       test_util();
        "abort":      test_abort();
        "abort_one":  test_abort_one();
        "abort_idle": test_abort_idle();
        "abort_grant": test_abort_grant();
        "abort_slow_rows": test_abort_slow_rows();
        "abort_random_stop": test_abort_random_stop();
        "abort_faults": test_abort_faults();
        "fault_order": test_fault_order();
        "cpl_order":  test_cpl_order();
        "fairness":   test_fairness(1'b0);
        "fairness_mixed": test_fairness(1'b1);
        "isolation":  test_isolation();
        "util_one_queue": test_util_one_queue();
        "wr_slow":    test_wr_slow();
        "ctl_blocked": test_ctl_blocked();
        "mean_short": test_mean_short();
        "cache_hot":  test_cache_hot();
        "cache_abort_merge": test_cache_abort_merge();
        "cache_slverr_merge": test_cache_slverr_merge();
        "cache_rewrite": test_cache_rewrite();
        "cache_waymask": test_cache_waymask();
        "cache_random": test_cache_random();
        "cache_reset": test_cache_reset();
        "cache_bursts": test_cache_bursts();
        "cache_inval_rewrite": test_cache_inval_rewrite();
        "rsv_limit":  test_rsv_limit();
        "inval_active": test_inval_active();
        "stress_long_s1", "stress_long_s2", "stress_long_s3": test_stress_long();
        "desc_range": test_desc_range();
        "offset_edges": test_offset_edges();
        "disable_busy": test_disable_busy();
        "cpl_response": test_cpl_response();
        "axi_reads":  test_axi_reads();
        "axi_writes": test_axi_writes();
        "quota_caps": test_quota_caps();
        "array_unused": test_array_unused();
        "freeze_abort": test_freeze_abort();
        "write_err":  test_write_err();
        "long_bags":  test_long_bags();
        "zero_weight": test_zero_weight();
        "slot_extent": test_slot_extent();
        "upd_sgd":    test_upd_numerics(1'b0);
        "upd_adagrad": test_upd_numerics(1'b1);
        "upd_stride72": test_upd_stride72();
        "upd_rowerr": test_upd_rowerr();
        "upd_graderr": test_upd_graderr();
        "upd_werr":   test_upd_werr();
        "upd_split_werr": test_upd_split_werr();
        "upd_abort":  test_upd_abort();
        "upd_abort_stop": test_upd_abort_stop();
        "upd_repeat": test_upd_repeat();
        "upd_slow_wr": test_upd_slow_wr();
        "upd_fairness": test_upd_fairness();
        "upd_reset":  test_upd_reset();
        "upd_util_sgd": test_upd_util(1'b0);
        "upd_util_adagrad": test_upd_util(1'b1);
        "upd_validate": test_upd_validate();
        "upd_stress": test_upd_stress();
        "isolation_rst": test_isolation_rst();
        "wr_slow_rst": test_wr_slow_rst();
        "upd_slow_wr_rows": test_upd_slow_wr_rows();
        default: $fatal(1, "tb: unknown test %s", test_name);
      endcase
      $display("TEST PASSED");
      $finish;
    endtask
  endclass

endpackage
