// Reduction unit against a bag-level model of the pooling numerics.
module tb_red #(
    parameter int RANDOM_DOMAINS = 2
);

`include "emp_defs.vh"

  localparam int WATCHDOG = 400_000;
  localparam int DRAIN_LIMIT = 20_000;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                   deq_chunk_valid;
  logic                   red_chunk_ready;
  logic [CHUNK_W-1:0]     deq_chunk_data;
  logic [RM_W-1:0]        deq_chunk_meta;
  logic [CHUNK_ID_W-1:0]  deq_chunk_index;
  logic                   deq_chunk_last;
  logic                   red_out_valid;
  logic                   wr_out_ready;
  logic [FIN_W-1:0]       red_out_data;
  logic [FIN_GROUP_W-1:0] red_out_group;
  logic                   red_out_last;
  logic [RM_W-1:0]        red_out_meta;

  emp_red dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .deq_chunk_valid(deq_chunk_valid),
      .red_chunk_ready(red_chunk_ready),
      .deq_chunk_data (deq_chunk_data),
      .deq_chunk_meta (deq_chunk_meta),
      .deq_chunk_index(deq_chunk_index),
      .deq_chunk_last (deq_chunk_last),
      .red_out_valid  (red_out_valid),
      .wr_out_ready   (wr_out_ready),
      .red_out_data   (red_out_data),
      .red_out_group  (red_out_group),
      .red_out_last   (red_out_last),
      .red_out_meta   (red_out_meta)
  );

  // ---------------------------------------------------------------- numerics
  function automatic bit is_nan(logic [31:0] f);
    return (f[30:23] == 8'hFF) && (f[22:0] != 0);
  endfunction

  function automatic bit is_inf(logic [31:0] f);
    return (f[30:23] == 8'hFF) && (f[22:0] == 0);
  endfunction

  function automatic real to_real(logic [31:0] f);
    logic [63:0] bits;
    int top;
    bits = {f[31], 63'b0};
    if (f[30:23] != 0) begin
      bits[62:52] = 11'(int'(f[30:23]) - 127 + 1023);
      bits[51:29] = f[22:0];
    end else if (f[22:0] != 0) begin
      top = 0;
      for (int i = 0; i < 23; i++) if (f[i]) top = i;
      bits[62:52] = 11'(top - 149 + 1023);
      bits[51:0] = 52'(f[22:0]) << (52 - top);
    end
    return $bitstoreal(bits);
  endfunction

  function automatic logic [31:0] to_fp32(real x);
    logic [63:0] bits;
    longint unsigned mant, quot, rest, half, packed_bits;
    int exp32, shift;
    bits = $realtobits(x);
    if (bits[62:0] == 0) return {bits[63], 31'b0};
    mant  = {1'b1, bits[51:0]};
    exp32 = int'(bits[62:52]) - 1023 + 127;
    shift = (exp32 >= 1) ? 29 : 29 + 1 - exp32;
    if (shift > 60) return {bits[63], 31'b0};
    quot = mant >> shift;
    rest = mant & ((64'd1 << shift) - 1);
    half = 64'd1 << (shift - 1);
    if (rest > half || (rest == half && quot[0])) quot = quot + 1;
    packed_bits = (exp32 >= 1) ? ((longint'(exp32 - 1) << 23) + quot) : quot;
    if (packed_bits >= 64'h7F80_0000) return {bits[63], 31'h7F80_0000};
    return {bits[63], packed_bits[30:0]};
  endfunction

  function automatic logic [31:0] fadd(logic [31:0] a, logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a) && is_inf(b)) return (a[31] == b[31]) ? a : QNAN;
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    return to_fp32(to_real(a) + to_real(b));
  endfunction

  function automatic logic [31:0] fmul(logic [31:0] a, logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((is_inf(a) && b[30:0] == 0) || (is_inf(b) && a[30:0] == 0)) return QNAN;
    if (is_inf(a) || is_inf(b)) return {a[31] ^ b[31], 31'h7F80_0000};
    return to_fp32(to_real(a) * to_real(b));
  endfunction

  // Correctly rounded 1/len by long division, a guard bit and a sticky bit
  function automatic logic [31:0] recip_rn(int unsigned len);
    longint unsigned num, quot, mant;
    int e = 0;
    int expo;
    while ((len >> (e + 1)) != 0) e++;
    if (len == (32'd1 << e)) return {1'b0, 8'(127 - e), 23'b0};
    num = 64'd1 << (e + 25);
    quot = num / len;
    mant = quot >> 1;
    if (quot[0] && ((num % len) != 0 || mant[0])) mant++;
    expo = 126 - e;
    if (mant == (64'd1 << 24)) begin
      mant = mant >> 1;
      expo++;
    end
    return {1'b0, 8'(expo), mant[22:0]};
  endfunction

  // Larger of two non-NaN values, -0 below +0
  function automatic logic [31:0] fmax(logic [31:0] a, logic [31:0] b);
    real ra, rb;
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a)) return a[31] ? b : a;
    if (is_inf(b)) return b[31] ? a : b;
    ra = to_real(a);
    rb = to_real(b);
    if (ra > rb) return a;
    if (rb > ra) return b;
    return (a[31] && !b[31]) ? b : a;
  endfunction

  // ---------------------------------------------------------------- stimulus
  typedef struct {
    logic [RM_W-1:0]       meta;
    logic [CHUNK_W-1:0]    data;
    logic [CHUNK_ID_W-1:0] index;
    bit                    last;
  } chunk_t;

  typedef struct {
    logic [KIND_W-1:0]      kind;
    logic [JSLOT_W-1:0]     jslot;
    logic [BAG_W-1:0]       bag;
    logic [FIN_GROUP_W-1:0] group;
    bit                     last;
    logic [FIN_W-1:0]       data;
    logic [RM_W-1:0]        meta;
  } out_t;

  typedef chunk_t row_t[$];

  row_t   dom_rows[NUM_DOMAINS][$];
  out_t   expect_q[NUM_DOMAINS][$];
  chunk_t stream[$];
  int     out_seen = 0;
  int     stall_cycles = 0;
  bit     count_stalls = 0;
  longint cycle = 0;

  function automatic logic [RM_W-1:0] make_meta(logic [KIND_W-1:0] kind, int domain, int jslot,
                                                int bag, int len, int pos, bit last, int dim,
                                                logic [MODE_W-1:0] mode);
    logic [RM_W-1:0] m;
    m = '0;
    m[RM_KIND_LSB+:KIND_W] = kind;
    m[RM_JSLOT_LSB+:JSLOT_W] = JSLOT_W'(jslot);
    m[RM_DOMAIN_LSB+:DOMAIN_W] = DOMAIN_W'(domain);
    m[RM_BAG_LSB+:BAG_W] = BAG_W'(bag);
    m[RM_LEN_LSB+:LEN_W] = LEN_W'(len);
    m[RM_PART_LSB+:2] = 2'(pos % 4);
    m[RM_FIRST_BIT] = (pos < 4);
    m[RM_LAST_BIT] = last;
    // Mean items carry RN(1/len). Weighted-sum items keep a weight that
    // emp_deq has already applied, so emp_red must ignore it.
    if (mode == MODE_MEAN && len >= 1) m[RM_WEIGHT_LSB+:FP_W] = recip_rn(len);
    else if (mode == MODE_WSUM) m[RM_WEIGHT_LSB+:FP_W] = {1'b0, 8'($urandom_range(100, 150)), 23'($urandom)};
    else m[RM_WEIGHT_LSB+:FP_W] = 32'h3F80_0000;
    m[RM_DIM_LSB+:DIM_W] = DIM_W'(dim);
    m[RM_MODE_LSB+:MODE_W] = mode;
    m[RM_DETAIL_LSB+:DETAIL_W] = {$urandom, $urandom};
    return m;
  endfunction

  // Element values: mostly normal numbers of similar size, some specials
  function automatic logic [31:0] rand_value(int special_pct);
    logic [31:0] v;
    int r = $urandom_range(0, 99);
    v = $urandom;
    if (r < special_pct) begin
      case ($urandom_range(0, 6))
        0: v = 32'h8000_0000;
        1: v = 32'h0000_0000;
        2: v = $urandom_range(0, 1) ? 32'h7FC0_0000 : (32'hFF80_0001 | ($urandom & 32'h003F_FFFF));
        3: v = {v[31], 31'h7F80_0000};
        4: v[30:23] = 8'h00;
        5: v = {v[31], 8'h01, v[22:0]};
        default: v = {v[31], 8'h7F, 23'h0};
      endcase
    end else begin
      v[30:23] = 8'($urandom_range(118, 132));
    end
    return v;
  endfunction

  // One bag: rows go to the domain's list, results to its expected queue.
  // Positions in zero_mask, and zero_pct of the rest, are ZERO rows of weight
  // zero_weight, sent as one item when zero_single is 1, whole when it is 0
  // and either way at random when it is -1.
  typedef enum int {V_RANDOM, V_NEG_ZERO, V_SPECIAL, V_BF16} vals_t;

  task automatic add_bag(int domain, int jslot, int bag, logic [MODE_W-1:0] mode, int dim, int len,
                         vals_t vals, int zero_pct = 0, int fault_pos = -1, int zero_mask = 0,
                         logic [31:0] zero_weight = 32'h3F80_0000, int zero_single = -1);
    logic [31:0] elem[][];
    logic [31:0] partial[4][];
    bit written[4];
    bit is_zero[];
    int nchunks = (dim + 31) / 32;
    // emp_deq weights a zero row like any other row
    logic [31:0] zero_value = (mode == MODE_WSUM) ? fmul(zero_weight, 32'h0) : 32'h0;
    elem = new[len];
    is_zero = new[len];
    for (int k = 0; k < 4; k++) begin
      partial[k] = new[dim];
      written[k] = 0;
    end

    // Row values
    for (int p = 0; p < len; p++) begin
      elem[p] = new[dim];
      is_zero[p] = ($urandom_range(0, 99) < zero_pct) || (p < 32 && zero_mask[p]);
      for (int e = 0; e < dim; e++) begin
        case (vals)
          V_NEG_ZERO: elem[p][e] = 32'h8000_0000;
          V_SPECIAL:  elem[p][e] = rand_value(40);
          V_BF16:     elem[p][e] = rand_value(0) & 32'hFFFF_0000;
          default:    elem[p][e] = rand_value(2);
        endcase
        if (is_zero[p]) elem[p][e] = zero_value;
      end
    end

    // Rows as chunks, up to a fault
    for (int p = 0; p < len; p++) begin
      row_t row;
      logic [KIND_W-1:0] kind;
      if (p == fault_pos) break;
      kind = is_zero[p] ? KIND_ZERO : KIND_ROW;
      row = {};
      for (int c = 0; c < nchunks; c++) begin
        chunk_t ch;
        ch.meta = make_meta(kind, domain, jslot, bag, len, p, p == len - 1, dim, mode);
        if (is_zero[p] && mode == MODE_WSUM) ch.meta[RM_WEIGHT_LSB+:FP_W] = zero_weight;
        ch.index = CHUNK_ID_W'(c);
        ch.last = (c == nchunks - 1);
        ch.data = '0;
        for (int l = 0; l < LANES; l++) begin
          if (32 * c + l < dim) ch.data[l*FP_W+:FP_W] = elem[p][32*c+l];
        end
        row.push_back(ch);
      end
      // A ZERO row also comes as a single item
      if (is_zero[p] && ((zero_single < 0) ? ($urandom_range(0, 1) != 0) : (zero_single != 0))) begin
        chunk_t single = row[0];
        single.last = 1'b1;
        row = {single};
      end
      dom_rows[domain].push_back(row);
    end

    if (fault_pos >= 0 && fault_pos < len) begin
      chunk_t mk;
      mk.meta = make_meta(KIND_FAULT, domain, jslot, bag, len, 0, 1'b1, dim, mode);
      mk.meta[RM_CODE_LSB+:CODE_W] = CODE_ROW_READ;
      mk.index = '0;
      mk.last = 1'b1;
      mk.data = '0;
      dom_rows[domain].push_back('{mk});
      expect_marker(domain, mk.meta);
      return;
    end

    // Reference: partials in position order, then (p0+p1)+(p2+p3)
    for (int e = 0; e < dim; e++) begin
      logic [31:0] result;
      for (int k = 0; k < 4; k++) partial[k][e] = 32'h0;
      for (int p = 0; p < len; p++) begin
        if (mode == MODE_MAX) begin
          partial[p%4][e] = (p < 4) ? (is_nan(elem[p][e]) ? QNAN : elem[p][e])
                                    : fmax(partial[p%4][e], elem[p][e]);
        end else begin
          partial[p%4][e] = fadd(partial[p%4][e], elem[p][e]);
        end
      end
      if (mode == MODE_MAX) begin
        result = elem[0][e];
        for (int p = 0; p < len; p++) result = fmax(result, elem[p][e]);
        if (is_nan(result)) result = QNAN;
      end else begin
        result = fadd(fadd(partial[0][e], partial[1][e]), fadd(partial[2][e], partial[3][e]));
        if (mode == MODE_MEAN) result = fmul(result, recip_rn(len));
      end
      elem[0][e] = result;
    end
    for (int g = 0; g < dim / 8; g++) begin
      out_t o;
      o.kind = KIND_ROW;
      o.jslot = JSLOT_W'(jslot);
      o.bag = BAG_W'(bag);
      o.group = FIN_GROUP_W'(g);
      o.last = (g == dim / 8 - 1);
      for (int l = 0; l < FIN_ELEMS; l++) o.data[l*FP_W+:FP_W] = elem[0][8*g+l];
      o.meta = '0;
      expect_q[domain].push_back(o);
    end
  endtask

  task automatic expect_marker(int domain, logic [RM_W-1:0] meta);
    out_t o;
    o.kind = meta[RM_KIND_LSB+:KIND_W];
    o.jslot = meta[RM_JSLOT_LSB+:JSLOT_W];
    o.bag = meta[RM_BAG_LSB+:BAG_W];
    o.group = '0;
    o.last = 1'b1;
    o.data = '0;
    o.meta = meta;
    expect_q[domain].push_back(o);
  endtask

  task automatic add_marker(int domain, int jslot, int bag, logic [KIND_W-1:0] kind, int dim,
                            logic [MODE_W-1:0] mode);
    chunk_t mk;
    mk.meta = make_meta(kind, domain, jslot, bag, 0, 0, 1'b1, dim, mode);
    mk.index = '0;
    mk.last = 1'b1;
    mk.data = '0;
    dom_rows[domain].push_back('{mk});
    if (kind == KIND_EMPTY) begin
      for (int g = 0; g < dim / 8; g++) begin
        out_t o;
        o.kind = KIND_ROW;
        o.jslot = JSLOT_W'(jslot);
        o.bag = BAG_W'(bag);
        o.group = FIN_GROUP_W'(g);
        o.last = (g == dim / 8 - 1);
        o.data = '0;
        o.meta = '0;
        expect_q[domain].push_back(o);
      end
    end else begin
      expect_marker(domain, mk.meta);
    end
  endtask

  // Merge the domains' rows into one stream, a whole row at a time
  task automatic merge_rows(bit round_robin);
    int next = 0;
    forever begin
      int ready_doms[$];
      int d;
      for (int i = 0; i < NUM_DOMAINS; i++) if (dom_rows[i].size() != 0) ready_doms.push_back(i);
      if (ready_doms.size() == 0) break;
      if (round_robin) begin
        d = -1;
        for (int i = 0; i < NUM_DOMAINS && d < 0; i++) begin
          if (dom_rows[(next + i) % NUM_DOMAINS].size() != 0) d = (next + i) % NUM_DOMAINS;
        end
        next = d + 1;
      end else begin
        d = ready_doms[$urandom_range(0, ready_doms.size() - 1)];
      end
      begin
        row_t row = dom_rows[d].pop_front();
        foreach (row[i]) stream.push_back(row[i]);
      end
    end
  endtask

  // ---------------------------------------------------------------- driver
  int valid_pct = 100;
  int ready_pct = 100;
  bit stop_driver = 0;

  task automatic send_stream();
    while (stream.size() != 0 && !stop_driver) begin
      chunk_t ch = stream[0];
      @(negedge clk);
      if (!rst_n) continue;
      if ($urandom_range(1, 100) <= valid_pct) begin
        deq_chunk_valid = 1'b1;
        deq_chunk_meta = ch.meta;
        deq_chunk_data = ch.data;
        deq_chunk_index = ch.index;
        deq_chunk_last = ch.last;
        // Hold until accepted
        forever begin
          @(posedge clk);
          if (count_stalls && !red_chunk_ready) stall_cycles++;
          if (red_chunk_ready || stop_driver) break;
          @(negedge clk);
        end
        void'(stream.pop_front());
        #1;
        deq_chunk_valid = 1'b0;
        deq_chunk_meta = {6{$urandom}};
        deq_chunk_data = {32{$urandom}};
      end
    end
  endtask

  always @(negedge clk) wr_out_ready = ($urandom_range(1, 100) <= ready_pct);

  function automatic int pending();
    int n = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) n += expect_q[d].size();
    return n;
  endfunction

  task automatic drain();
    int waited = 0;
    while (pending() != 0 || stream.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) $fatal(1, "drain timeout, %0d outputs missing", pending());
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic run_phase(string name, bit round_robin = 0);
    merge_rows(round_robin);
    send_stream();
    drain();
    $display("phase %s done, %0d outputs checked", name, out_seen);
  endtask

  // Sends the merged stream with the input always valid and returns the
  // lane rate, chunks accepted per cycle while the stream lasted
  task automatic measure_rate(bit round_robin, output real rate);
    int chunks;
    merge_rows(round_robin);
    chunks = stream.size();
    stall_cycles = 0;
    count_stalls = 1;
    send_stream();
    count_stalls = 0;
    drain();
    rate = real'(chunks) / real'(chunks + stall_cycles);
  endtask

  // Sends the merged stream with the input always valid and returns the bag
  // rate, bags finished per cycle from the first chunk to the last output
  task automatic measure_bags(int bags, bit round_robin, output real rate);
    longint start;
    merge_rows(round_robin);
    @(negedge clk);
    start = cycle;
    send_stream();
    while (pending() != 0) @(posedge clk);
    rate = real'(bags) / real'(cycle - start);
    drain();
  endtask

  // ---------------------------------------------------------------- checker
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("stream %0d pending %0d valid %b ready %b out_valid %b", stream.size(), pending(), deq_chunk_valid,
               red_chunk_ready, red_out_valid);
      $fatal(1, "watchdog: test did not finish");
    end
    if (rst_n && red_out_valid && wr_out_ready) begin
      int d;
      out_t o;
      d = int'(red_out_meta[RM_DOMAIN_LSB+:DOMAIN_W]);
      if (expect_q[d].size() == 0) $fatal(1, "unexpected output for domain %0d kind %0d group %0d meta %h", d, red_out_meta[RM_KIND_LSB+:KIND_W], red_out_group, red_out_meta);
      o = expect_q[d].pop_front();
      if (red_out_meta[RM_KIND_LSB+:KIND_W] !== o.kind || red_out_meta[RM_JSLOT_LSB+:JSLOT_W] !== o.jslot ||
          red_out_meta[RM_BAG_LSB+:BAG_W] !== o.bag)
        $fatal(1, "domain %0d: meta kind %0d jslot %0d bag %0d, want %0d %0d %0d", d,
               red_out_meta[RM_KIND_LSB+:KIND_W], red_out_meta[RM_JSLOT_LSB+:JSLOT_W],
               red_out_meta[RM_BAG_LSB+:BAG_W], o.kind, o.jslot, o.bag);
      if (red_out_group !== o.group || red_out_last !== o.last)
        $fatal(1, "domain %0d bag %0d: group %0d last %0d, want %0d %0d", d, o.bag, red_out_group,
               red_out_last, o.group, o.last);
      if (o.kind == KIND_FAULT || o.kind == KIND_END) begin
        if (red_out_meta !== o.meta) $fatal(1, "domain %0d: marker meta differs", d);
      end else begin
        for (int l = 0; l < FIN_ELEMS; l++) begin
          if (red_out_data[l*FP_W+:FP_W] !== o.data[l*FP_W+:FP_W])
            $fatal(1, "domain %0d bag %0d group %0d elem %0d: got %h want %h", d, o.bag, o.group, l,
                   red_out_data[l*FP_W+:FP_W], o.data[l*FP_W+:FP_W]);
        end
      end
      out_seen++;
    end
  end

  // ---------------------------------------------------------------- tests
  logic [MODE_W-1:0] all_modes[4] = '{MODE_SUM, MODE_WSUM, MODE_MEAN, MODE_MAX};
  int dims[4] = '{8, 32, 40, 512};

  task automatic random_traffic(int bags, int max_len, int ndoms);
    int bag_no[NUM_DOMAINS];
    for (int d = 0; d < NUM_DOMAINS; d++) bag_no[d] = 0;
    for (int i = 0; i < bags; i++) begin
      int d = (ndoms == 2) ? 3 + 3 * $urandom_range(0, 1) : $urandom_range(0, ndoms - 1);
      int dim = ($urandom_range(0, 3) == 0) ? dims[$urandom_range(0, 3)] : 8 * $urandom_range(1, 64);
      logic [MODE_W-1:0] mode = all_modes[$urandom_range(0, 3)];
      int r = $urandom_range(0, 99);
      if (r < 5) add_marker(d, d, bag_no[d], KIND_EMPTY, dim, mode);
      else if (r < 8) add_marker(d, d, bag_no[d], KIND_END, dim, mode);
      else if (r < 12) add_bag(d, d, bag_no[d], mode, dim, $urandom_range(2, max_len), V_RANDOM, 5,
                               $urandom_range(0, 3));
      else add_bag(d, d, bag_no[d], mode, dim, $urandom_range(1, max_len),
                   ($urandom_range(0, 9) == 0) ? V_SPECIAL : V_RANDOM, 5);
      bag_no[d]++;
    end
  endtask

  initial begin
    process::self().srandom(32'h0E9A_0001);
    deq_chunk_valid = 1'b0;
    deq_chunk_meta = '0;
    deq_chunk_data = '0;
    deq_chunk_index = '0;
    deq_chunk_last = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // -0 rows in every mode, several lengths
    foreach (all_modes[m]) begin
      add_bag(0, 1, 0, all_modes[m], 32, 1, V_NEG_ZERO);
      add_bag(0, 1, 1, all_modes[m], 40, 4, V_NEG_ZERO);
      add_bag(0, 1, 2, all_modes[m], 8, 6, V_NEG_ZERO);
    end
    run_phase("negative zero");

    // Bag of one after a bag of 32, no stale partials
    foreach (all_modes[m]) begin
      add_bag(1, 2, 0, all_modes[m], 40, 32, V_RANDOM);
      add_bag(1, 2, 1, all_modes[m], 40, 1, V_RANDOM);
      add_bag(1, 2, 2, all_modes[m], 40, 3, V_RANDOM);
    end
    run_phase("short after long");

    // Max with NaN, infinities and both zeros
    for (int i = 0; i < 6; i++) add_bag(2, 3, i, MODE_MAX, 32, 1 + i * 3, V_SPECIAL);
    for (int i = 0; i < 6; i++) add_bag(2, 3, 6 + i, MODE_SUM, 32, 1 + i * 3, V_SPECIAL);
    run_phase("specials");

    // Mean, weighted sum and every dimension of interest
    foreach (dims[i]) begin
      add_bag(3, 4, 2 * i, MODE_MEAN, dims[i], 1 + 7 * i, V_RANDOM);
      add_bag(3, 4, 2 * i + 1, MODE_WSUM, dims[i], 5 + i, V_RANDOM);
    end
    run_phase("mean and dims");

    // Empty bags and ZERO rows
    add_marker(4, 5, 0, KIND_EMPTY, 40, MODE_MAX);
    add_bag(4, 5, 1, MODE_MAX, 40, 5, V_RANDOM, 50);
    add_marker(4, 5, 2, KIND_EMPTY, 512, MODE_MEAN);
    add_bag(4, 5, 3, MODE_SUM, 512, 6, V_NEG_ZERO, 50);
    add_marker(4, 5, 4, KIND_END, 8, MODE_SUM);
    run_phase("empty and zero rows");

    // Zero rows under special and negative weights, whole and as one item,
    // alone and among other rows, then max and mean bags with zero rows
    begin
      logic [31:0] zero_weights[5] = '{32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001, 32'hC040_0000};
      int bag = 0;
      foreach (zero_weights[w]) begin
        add_bag(6, 30, bag++, MODE_WSUM, 16, 1, V_RANDOM, 0, -1, 'b1, zero_weights[w], 0);
        add_bag(6, 30, bag++, MODE_WSUM, 16, 3, V_RANDOM, 0, -1, 'b010, zero_weights[w], 0);
        for (int single = 0; single < 2; single++) begin
          add_bag(6, 30, bag++, MODE_WSUM, 72, 1, V_RANDOM, 0, -1, 'b1, zero_weights[w], single);
          add_bag(6, 30, bag++, MODE_WSUM, 72, 3, V_RANDOM, 0, -1, 'b010, zero_weights[w], single);
          add_bag(6, 30, bag++, MODE_WSUM, 512, 6, V_RANDOM, 0, -1, 'b100001, zero_weights[w], single);
        end
      end
      for (int single = 0; single < 2; single++) begin
        add_bag(6, 30, bag++, MODE_MAX, 72, 1, V_RANDOM, 0, -1, 'b1, 32'h7F80_0000, single);
        add_bag(6, 30, bag++, MODE_MAX, 72, 2, V_RANDOM, 0, -1, 'b10, 32'h7F80_0000, single);
        add_bag(6, 30, bag++, MODE_MAX, 72, 6, V_NEG_ZERO, 0, -1, 'b001010, 32'h7FC0_0000, single);
        add_bag(6, 30, bag++, MODE_MEAN, 72, 1, V_RANDOM, 0, -1, 'b1, 32'h7F80_0000, single);
        add_bag(6, 30, bag++, MODE_MEAN, 72, 5, V_RANDOM, 0, -1, 'b01010, 32'hFF80_0000, single);
        add_bag(6, 30, bag++, MODE_SUM, 72, 3, V_RANDOM, 0, -1, 'b100, 32'h7F80_0001, single);
      end
      run_phase("weighted zero rows");
    end

    // FAULT in mid-bag, then the same domain's next bag
    add_bag(5, 6, 0, MODE_SUM, 64, 7, V_RANDOM);
    add_bag(5, 6, 1, MODE_SUM, 64, 7, V_RANDOM, 0, 3);
    add_marker(5, 6, 2, KIND_END, 64, MODE_SUM);
    add_bag(5, 7, 0, MODE_MEAN, 64, 2, V_RANDOM);
    add_bag(5, 7, 1, MODE_MAX, 96, 9, V_RANDOM, 0, 6);
    add_bag(5, 8, 0, MODE_MAX, 96, 9, V_RANDOM);
    add_bag(6, 9, 0, MODE_MEAN, 32, 3, V_RANDOM, 0, 2);
    add_bag(6, 10, 0, MODE_MEAN, 32, 3, V_RANDOM);
    run_phase("fault");

    // One-chunk rows back to back must never stall, one domain then two
    for (int i = 0; i < 4; i++) add_bag(0, 11, i, all_modes[i], 32, 32, V_RANDOM);
    merge_rows(0);
    count_stalls = 1;
    send_stream();
    count_stalls = 0;
    drain();
    if (stall_cycles != 0) $fatal(1, "one-chunk rows stalled %0d cycles", stall_cycles);
    for (int i = 0; i < 4; i++) begin
      add_bag(1, 12, i, all_modes[i], 8, 24, V_RANDOM);
      add_bag(2, 13, i, all_modes[3 - i], 16, 24, V_RANDOM);
    end
    merge_rows(1);
    count_stalls = 1;
    send_stream();
    count_stalls = 0;
    drain();
    if (stall_cycles != 0) $fatal(1, "interleaved one-chunk rows stalled %0d cycles", stall_cycles);
    $display("phase no stall done, %0d outputs checked", out_seen);

    // Two domains interleaved bag by bag
    for (int i = 0; i < 8; i++) begin
      add_bag(3, 14, i, all_modes[i % 4], 40, 1 + (i * 5) % 11, V_RANDOM);
      add_bag(7, 15, i, all_modes[(i + 1) % 4], 72, 1 + (i * 3) % 7, V_RANDOM);
    end
    run_phase("two domains", 1);

    // Three domains interleaved row by row with bags of five rows. Every bag
    // has final rows in flight while the other two domains send theirs.
    for (int i = 0; i < 6; i++) begin
      for (int d = 0; d < 3; d++) add_bag(d, 16 + d, i, all_modes[(i + d) % 4], 64, 5, V_RANDOM);
    end
    run_phase("three domains row by row", 1);
    for (int i = 0; i < 6; i++) begin
      for (int d = 0; d < 3; d++) add_bag(4 + d, 19 + d, i, all_modes[(i + d) % 4], 8, 5, V_RANDOM);
    end
    ready_pct = 30;
    run_phase("three domains one-chunk rows, slow writer", 1);
    ready_pct = 100;

    // Lane rate for BF16 rows of dim 128 in bags of 32, one domain back to
    // back, then four domains interleaved row by row
    begin
      real rate;
      for (int i = 0; i < 16; i++) add_bag(3, 22, i, MODE_SUM, 128, 32, V_BF16);
      measure_rate(0, rate);
      $display("lane rate dim 128 bags of 32, one domain: %0.4f chunks per cycle, %0d stall cycles", rate,
               stall_cycles);
      if (stall_cycles != 0) $fatal(1, "dim 128 rows stalled %0d cycles", stall_cycles);
      for (int i = 0; i < 8; i++) begin
        for (int d = 0; d < 4; d++) add_bag(d, 24 + d, i, MODE_SUM, 128, 32, V_BF16);
      end
      measure_rate(1, rate);
      $display("lane rate dim 128 bags of 32, four domains: %0.4f chunks per cycle, %0d stall cycles", rate,
               stall_cycles);
    end

    // Short mean bags back to back. The finisher takes the reciprocal from
    // the meta, so a bag of one row must not wait for it.
    begin
      real rate;
      int bags = 2000;
      for (int i = 0; i < bags; i++) begin
        add_bag(i % 4, 28 + i % 4, i / 4, MODE_MEAN, ($urandom_range(0, 3) == 0) ? 32 : 8,
                $urandom_range(1, 3), V_RANDOM);
      end
      measure_bags(bags, 1, rate);
      $display("mean bag rate, bags of one to three rows: %0.4f bags per cycle over %0d bags", rate, bags);
    end

    // Random traffic with backpressure on both sides
    valid_pct = 70;
    ready_pct = 60;
    random_traffic(300, 12, RANDOM_DOMAINS);
    run_phase("random backpressure");
    valid_pct = 100;
    ready_pct = 15;
    random_traffic(150, 6, RANDOM_DOMAINS);
    run_phase("slow writer");

    // Reset in mid-traffic, then traffic in the first cycle after reset
    ready_pct = 50;
    random_traffic(80, 10, RANDOM_DOMAINS);
    merge_rows(0);
    fork
      send_stream();
      begin
        repeat (400) @(posedge clk);
        stop_driver = 1;
      end
    join
    @(negedge clk);
    rst_n = 1'b0;
    deq_chunk_valid = 1'b0;
    stream.delete();
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      expect_q[d].delete();
      dom_rows[d].delete();
    end
    repeat (3) @(negedge clk);
    stop_driver = 0;
    if (red_out_valid !== 1'b0 || red_chunk_ready !== 1'b0) $fatal(1, "outputs active in reset");
    rst_n = 1'b1;
    valid_pct = 100;
    random_traffic(100, 10, RANDOM_DOMAINS);
    run_phase("after reset");

    $display("%0d outputs checked", out_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
