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

    // Error injection by line region and by beat of a burst
    logic [ADDR_W-1:0] rerr_base [$];
    logic [ADDR_W:0]   rerr_size [$];
    logic [1:0]        rerr_resp [$];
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

    function void add_read_error(input logic [ADDR_W-1:0] base, input logic [ADDR_W:0] size,
                                           input logic [1:0] resp);
      rerr_base.push_back(base);
      rerr_size.push_back(size);
      rerr_resp.push_back(resp);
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
      werr_base.delete();
      werr_size.delete();
      werr_resp.delete();
      berr_addr.delete();
      berr_beat.delete();
      berr_resp.delete();
    endfunction

    function void set_window(input int d, input int w, input logic [ADDR_W-1:0] base,
                                       input logic [ADDR_W-1:0] size);
      win_lo[d][w] = {1'b0, base};
      win_hi[d][w] = {1'b0, base} + {1'b0, size};
    endfunction

    function void set_extent(input int d, input int s, input logic [ADDR_W:0] lo,
                                       input logic [ADDR_W:0] hi);
      ext_lo[d][s] = lo;
      ext_hi[d][s] = hi;
    endfunction

    function void set_queue_domain(input int q, input int d);
      queue_domain[q] = d[DOMAIN_W-1:0];
    endfunction

    // Whole burst inside one window or slot extent of the domain
    function bit in_domain(input logic [DOMAIN_W-1:0] d, input logic [ADDR_W-1:0] addr,
                                     input int unsigned bytes);
      logic [ADDR_W:0] lo;
      logic [ADDR_W:0] hi;
      lo = {1'b0, addr};
      hi = lo + bytes;
      for (int w = 0; w < WINDOWS_PER_DOMAIN; w++)
        if (win_hi[d][w] > win_lo[d][w] && lo >= win_lo[d][w] && hi <= win_hi[d][w]) return 1'b1;
      for (int s = 0; s < SLOTS_PER_DOMAIN; s++)
        if (ext_hi[d][s] > ext_lo[d][s] && lo >= ext_lo[d][s] && hi <= ext_hi[d][s]) return 1'b1;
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

    function logic [1:0] read_resp(input logic [ADDR_W-1:0] burst_addr, input int unsigned beat);
      logic [1:0] resp;
      logic [ADDR_W-1:0] line_addr;
      resp = AXI_RESP_OKAY;
      line_addr = burst_addr + ADDR_W'(beat) * LINE_BYTES;
      foreach (rerr_base[i]) if (line_hits(line_addr, rerr_base[i], rerr_size[i])) resp = worse(resp, rerr_resp[i]);
      foreach (berr_addr[i]) if (berr_addr[i] == burst_addr && berr_beat[i] == beat) resp = worse(resp, berr_resp[i]);
      return resp;
    endfunction

    function logic [1:0] write_beat_resp(input logic [ADDR_W-1:0] line_addr);
      logic [1:0] resp;
      resp = AXI_RESP_OKAY;
      foreach (werr_base[i]) if (line_hits(line_addr, werr_base[i], werr_size[i])) resp = worse(resp, werr_resp[i]);
      return resp;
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
      if (!in_domain(domain, addr, bytes))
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

    // A row of one value in every element
    function void const_row(ref byte unsigned data[$], input int unsigned fmt, input int unsigned dim,
                                      input logic [31:0] fp32, input logic [15:0] half);
      for (int e = 0; e < int'(dim); e++) begin
        if (fmt == FMT_FP32) push32(data, fp32);
        else begin
          data.push_back(half[7:0]);
          data.push_back(half[15:8]);
        end
      end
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
      @(negedge vif.clk);
      vif.apb_psel = 1'b0;
      vif.apb_penable = 1'b0;
    endtask

    task apb_read(input logic [15:0] addr, output logic [31:0] data);
      logic err;
      apb_xfer(1'b0, addr, 32'd0, 4'd0, USER, data, err);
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
                 64'(row_bytes(cfg[SLOT_CFG_FMT_LSB+:FMT_W], cfg[SLOT_CFG_DIM_LSB+:DIM_W]));
            hi = (hi + 64'd63) & ~64'd63;
            mem.set_extent(d, s, lo[48:0], hi[48:0]);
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
                              input bit specials = 1'b0, input logic [47:0] base = '0, input bit cacheable = 1'b0);
      byte unsigned data[$];
      if (base == '0) base = table_base(d, s);
      apb_write(sreg(d, s, SREG_BASE_LO), base[31:0]);
      apb_write(sreg(d, s, SREG_BASE_HI), 32'(base[47:32]));
      apb_write(sreg(d, s, SREG_ROWS), rows);
      apb_write(sreg(d, s, SREG_STRIDE), stride);
      apb_write(sreg(d, s, SREG_CFG), (32'd1 << SLOT_CFG_VALID_BIT) | (32'(cacheable) << SLOT_CFG_CACHE_BIT) |
                                       (32'(fmt) << SLOT_CFG_FMT_LSB) | (32'(dim) << SLOT_CFG_DIM_LSB));
      slots[d][s].valid = 1'b1;
      slots[d][s].base = base;
      slots[d][s].rows = rows;
      slots[d][s].stride = stride;
      slots[d][s].dim = dim;
      slots[d][s].fmt = fmt;
      if (fill) begin
        for (int unsigned r = 0; r < rows; r++) begin
          data.delete();
          rand_row(data, fmt, dim, specials);
          mem_write_bytes(base + 48'(r) * 48'(stride), data);
        end
      end
    endtask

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

    task check_registers();
      logic [31:0] pending;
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

    // Dimensions 8 and 512 in every format and mode
    task test_dims();
      desc_t desc;
      int nbags;
      int unsigned lens[$];
      longint rows[$];
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 40, 32, 8, FMT_FP32);
      setup_slot(0, 1, 40, 2052, 512, FMT_FP32);
      setup_slot(0, 2, 40, 1028, 512, FMT_BF16);
      setup_slot(0, 3, 40, 520, 512, FMT_INT8);
      setup_slot(1, 0, 40, 16, 8, FMT_INT8);
      setup_slot(1, 1, 40, 16, 8, FMT_FP16);
      setup_slot(1, 2, 40, 1024, 512, FMT_FP16);
      setup_slot(1, 3, 40, 20, 8, FMT_BF16);
      setup_queue(0, 0, 3);
      setup_queue(1, 1, 3);
      for (int j = 0; j < 16; j++) begin
        lens.delete();
        rows.delete();
        nbags = urange(1, 4);
        for (int b = 0; b < nbags; b++) begin
          lens.push_back(urange(0, 9));
          for (int i = 0; i < int'(lens[b]); i++) rows.push_back(urand(40));
        end
        build_job(j % 2, (j / 2) % 4, (j / 8) + 2 * (j % 2), urand(2), urand(2), urand(2), lens, rows, desc);
        post_job(desc);
      end
      check_all();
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

    // Test selection and the first reset
    task run();
      int unsigned seed;
      vif.rst_n = 1'b0;
      vif.apb_psel = 1'b0;
      vif.apb_penable = 1'b0;
      vif.apb_pwrite = 1'b0;
      vif.apb_paddr = '0;
      vif.apb_pwdata = '0;
      vif.apb_pstrb = '0;
      vif.apb_pprot = '0;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "bf16_sum";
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
        "bf16_sum":   test_bf16_sum();
        "multi":      test_multi();
        "dims":       test_dims();
        "empty_one":  test_empty_one();
        "bag_one":    test_bag_one();
        "oob_zero":   test_oob_zero();
        "stride72":   test_stride72();
        "negzero":    test_negzero();
        "malformed":  test_malformed();
        "rowerr":     test_rowerr();
        "reset":      test_reset();
        "util":       test_util();
        default: $fatal(1, "tb: unknown test %s", test_name);
      endcase
      $display("TEST PASSED");
      $finish;
    endtask
  endclass

endpackage
