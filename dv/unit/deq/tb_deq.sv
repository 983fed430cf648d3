// Unit test of emp_deq against a binary32 element model.
module tb_deq;

  `include "emp_defs.vh"

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NUM_RANDOM_ROWS = 1500;
  localparam logic [31:0] ONE = 32'h3F80_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Reset is asserted as an edge so that the asynchronous reset takes hold at once
  initial #1 rst_n = 1'b0;

  logic                  rob_line_valid;
  logic                  deq_line_ready;
  logic [LINE_BITS-1:0]  rob_line_data;
  logic [RM_W-1:0]       rob_line_meta;
  logic                  rob_line_first;
  logic                  rob_line_last;
  logic                  rob_line_sb;
  logic                  deq_chunk_valid;
  logic                  red_chunk_ready;
  logic [CHUNK_W-1:0]    deq_chunk_data;
  logic [RM_W-1:0]       deq_chunk_meta;
  logic [CHUNK_ID_W-1:0] deq_chunk_index;
  logic                  deq_chunk_last;
  logic                  deq_uchunk_valid;
  logic                  upd_chunk_ready;
  logic [FP_W-1:0]       deq_chunk_state;

  emp_deq dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rob_line_valid  (rob_line_valid),
      .deq_line_ready  (deq_line_ready),
      .rob_line_data   (rob_line_data),
      .rob_line_meta   (rob_line_meta),
      .rob_line_first  (rob_line_first),
      .rob_line_last   (rob_line_last),
      .rob_line_sb     (rob_line_sb),
      .deq_chunk_valid (deq_chunk_valid),
      .red_chunk_ready (red_chunk_ready),
      .deq_chunk_data  (deq_chunk_data),
      .deq_chunk_meta  (deq_chunk_meta),
      .deq_chunk_index (deq_chunk_index),
      .deq_chunk_last  (deq_chunk_last),
      .deq_uchunk_valid(deq_uchunk_valid),
      .upd_chunk_ready (upd_chunk_ready),
      .deq_chunk_state (deq_chunk_state)
  );

  // Binary32 reference arithmetic

  // The simulator keeps shortreal as binary64, so the model works in reals and
  // rounds each result to binary32 itself. A product or sum of two binary32
  // values rounded in binary64 and then to binary32 is still correctly
  // rounded, because 53 >= 2 * 24 + 2.
  function automatic bit is_nan(input logic [31:0] x);
    return (x[30:23] == 8'hFF) && (x[22:0] != 0);
  endfunction

  function automatic logic [31:0] canon(input logic [31:0] x);
    return is_nan(x) ? FP32_QNAN : x;
  endfunction

  function automatic real f32_to_real(input logic [31:0] x);
    real v;
    if (x[30:23] == 8'hFF) return $bitstoreal({x[31], 11'h7FF, (x[22:0] != 0) ? 52'd1 : 52'd0});
    if (x[30:23] == 0) begin
      v = real'(x[22:0]) * $bitstoreal({1'b0, 11'(1023 - 149), 52'd0});
      return x[31] ? -v : v;
    end
    return $bitstoreal({x[31], 11'(int'(x[30:23]) - 127 + 1023), x[22:0], 29'd0});
  endfunction

  // Round a binary64 value to binary32, nearest even, subnormals kept
  function automatic logic [31:0] real_to_f32(input real r);
    logic [63:0] d;
    logic [63:0] sig;
    logic [63:0] kept;
    logic [63:0] rem;
    logic [63:0] half;
    int exp32;
    int shift;
    d = $realtobits(r);
    if (d[62:52] == 11'h7FF) return (d[51:0] != 0) ? FP32_QNAN : {d[63], 8'hFF, 23'd0};
    if (d[62:52] == 0) return {d[63], 31'd0};
    sig = {11'd0, 1'b1, d[51:0]};
    exp32 = int'(d[62:52]) - 1023 + 127;
    shift = 29 + ((exp32 <= 0) ? 1 - exp32 : 0);
    if (shift >= 54) return {d[63], 31'd0};
    kept = sig >> shift;
    rem = sig & ((64'd1 << shift) - 1);
    half = 64'd1 << (shift - 1);
    if (rem > half || (rem == half && kept[0])) kept = kept + 1;
    if (exp32 <= 0) return {d[63], kept[30:0]};
    if (kept == (64'd1 << 24)) begin
      kept = kept >> 1;
      exp32++;
    end
    if (exp32 >= 255) return {d[63], 8'hFF, 23'd0};
    return {d[63], 8'(exp32), kept[22:0]};
  endfunction

  function automatic logic [31:0] fmul(input logic [31:0] a, input logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return FP32_QNAN;
    return real_to_f32(f32_to_real(a) * f32_to_real(b));
  endfunction

  function automatic logic [31:0] fadd(input logic [31:0] a, input logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return FP32_QNAN;
    return real_to_f32(f32_to_real(a) + f32_to_real(b));
  endfunction

  // Exact widening written from the format definitions
  function automatic logic [31:0] ref_fp16(input logic [15:0] h);
    int e;
    int m;
    real v;
    e = h[14:10];
    m = h[9:0];
    if (e == 31) return (m != 0) ? FP32_QNAN : {h[15], 8'hFF, 23'd0};
    // Value is mant * 2^(exp - 25), scaled by exact halvings and doublings
    v = (e == 0) ? m : 1024 + m;
    for (int k = (e == 0) ? 1 : e; k < 25; k++) v = v / 2.0;
    for (int k = 25; k < e; k++) v = v * 2.0;
    if (h[15]) v = -v;
    if (e == 0 && m == 0) return {h[15], 31'd0};
    return real_to_f32(v);
  endfunction

  function automatic logic [31:0] ref_bf16(input logic [15:0] h);
    return canon({h, 16'd0});
  endfunction

  function automatic logic [31:0] ref_int8(input logic [7:0] q);
    int v;
    v = $signed(q);
    return real_to_f32(real'(v));
  endfunction

  // Random binary32 with a good share of zeros, subnormals, infinities and NaNs
  function automatic logic [31:0] rand_fp32();
    case ($urandom_range(0, 15))
      0: return {$urandom_range(0, 1) == 1, 31'd0};
      1: return {$urandom_range(0, 1) == 1, 8'd0, 23'($urandom)};
      2: return {$urandom_range(0, 1) == 1, 8'hFF, 23'd0};
      3: return {$urandom_range(0, 1) == 1, 8'hFF, 23'($urandom | 1)};
      4: return {$urandom_range(0, 1) == 1, 8'($urandom_range(1, 10)), 23'($urandom)};
      5: return {$urandom_range(0, 1) == 1, 8'($urandom_range(240, 254)), 23'($urandom)};
      default: return {$urandom_range(0, 1) == 1, 8'($urandom_range(100, 154)), 23'($urandom)};
    endcase
  endfunction

  function automatic logic [15:0] rand_half();
    case ($urandom_range(0, 9))
      0: return {$urandom_range(0, 1) == 1, 15'd0};
      1: return {$urandom_range(0, 1) == 1, 5'd0, 10'($urandom)};
      2: return {$urandom_range(0, 1) == 1, 5'h1F, 10'd0};
      3: return {$urandom_range(0, 1) == 1, 5'h1F, 10'($urandom | 1)};
      4: return {$urandom_range(0, 1) == 1, 8'hFF, 7'($urandom | 1)};
      5: return {$urandom_range(0, 1) == 1, 8'd0, 7'($urandom)};
      default: return 16'($urandom);
    endcase
  endfunction

  // Stimulus and expected chunks

  typedef struct {
    logic [LINE_BITS-1:0] data;
    logic [RM_W-1:0]      meta;
    bit                   first;
    bit                   last;
    bit                   sb;
  } line_t;

  typedef struct {
    logic [CHUNK_W-1:0]   data;
    logic [RM_W-1:0]      meta;
    int                   index;
    bit                   last;
    bit                   check_data;
    bit                   upd;
    logic [FP_W-1:0]      state;
  } chunk_t;

  line_t  line_q[$];
  chunk_t chunk_exp_q[$];
  int     rows_sent;
  int     chunks_seen;
  int     nan_lanes;
  int     subnormal_lanes;
  int     neg_zero_lanes;
  int     upd_rows_sent;
  int     upd_chunks_seen;
  int     states_checked;
  int     zeros_dropped;

  function automatic logic [RM_W-1:0] make_meta(input int kind, input int fmt, input int dim,
                                                input int mode, input logic [31:0] weight,
                                                input int skip, input int nlines);
    logic [RM_W-1:0] m;
    m = '0;
    m[RM_KIND_LSB +: KIND_W]        = kind[KIND_W-1:0];
    m[RM_JSLOT_LSB +: JSLOT_W]      = $urandom;
    m[RM_DOMAIN_LSB +: DOMAIN_W]    = $urandom;
    m[RM_BAG_LSB +: BAG_W]          = $urandom;
    m[RM_LEN_LSB +: LEN_W]          = $urandom_range(1, 64);
    m[RM_PART_LSB +: 2]             = $urandom;
    m[RM_FIRST_BIT]                 = $urandom;
    m[RM_LAST_BIT]                  = $urandom;
    m[RM_WEIGHT_LSB +: FP_W]        = weight;
    m[RM_DIM_LSB +: DIM_W]          = dim[DIM_W-1:0];
    m[RM_FMT_LSB +: FMT_W]          = fmt[FMT_W-1:0];
    m[RM_MODE_LSB +: MODE_W]        = mode[MODE_W-1:0];
    m[RM_SKIP_LSB +: 4]             = skip[3:0];
    m[RM_NLINES_LSB +: ROW_LINES_W] = nlines[ROW_LINES_W-1:0];
    m[RM_CODE_LSB +: CODE_W]        = $urandom;
    m[RM_DETAIL_LSB +: DETAIL_W]    = {$urandom, $urandom};
    return m;
  endfunction

  function automatic logic [31:0] rand_weight();
    case ($urandom_range(0, 5))
      0: return ONE;
      1: return 32'hBF80_0000;
      default: return rand_fp32();
    endcase
  endfunction

  // A table row at 4-byte offset skip*4 of its first line
  task automatic add_row(input int fmt, input int dim, input int skip, input int mode);
    logic [7:0]  bytes[];
    logic [31:0] elem[];
    logic [31:0] weight;
    logic [31:0] scale;
    logic [31:0] bias;
    logic [31:0] x;
    logic [31:0] y;
    logic [RM_W-1:0] meta;
    int es;
    int row_bytes;
    int nlines;
    int ofs;
    int chunks;
    line_t l;
    chunk_t c;

    es = (fmt == FMT_FP32) ? 4 : (fmt == FMT_INT8) ? 1 : 2;
    row_bytes = (fmt == FMT_INT8) ? dim + 8 : dim * es;
    nlines = (skip * 4 + row_bytes + LINE_BYTES - 1) / LINE_BYTES;
    bytes = new[nlines * LINE_BYTES];
    foreach (bytes[k]) bytes[k] = $urandom;
    ofs = skip * 4;

    // Element bytes, with special values mixed in
    for (int e = 0; e < dim; e++) begin
      case (fmt)
        FMT_FP32: begin
          x = rand_fp32();
          for (int b = 0; b < 4; b++) bytes[ofs + 4 * e + b] = x[8 * b +: 8];
        end
        FMT_FP16, FMT_BF16: begin
          x[15:0] = rand_half();
          bytes[ofs + 2 * e] = x[7:0];
          bytes[ofs + 2 * e + 1] = x[15:8];
        end
        default: ;
      endcase
    end
    scale = ($urandom_range(0, 3) == 0) ? rand_fp32() : {1'b0, 8'($urandom_range(100, 130)), 23'($urandom)};
    bias = ($urandom_range(0, 3) == 0) ? rand_fp32() : {1'($urandom), 8'($urandom_range(100, 130)), 23'($urandom)};
    if (fmt == FMT_INT8) begin
      for (int b = 0; b < 4; b++) begin
        bytes[ofs + dim + b] = scale[8 * b +: 8];
        bytes[ofs + dim + 4 + b] = bias[8 * b +: 8];
      end
    end

    weight = rand_weight();
    meta = make_meta(KIND_ROW, fmt, dim, mode, weight, skip, nlines);

    // Lines: scale and bias first for INT8
    l.meta = meta;
    if (fmt == FMT_INT8) begin
      int sa;
      int sb;
      sa = (ofs + dim) / LINE_BYTES;
      sb = (ofs + dim + 7) / LINE_BYTES;
      for (int k = sa; k <= sb; k++) begin
        for (int b = 0; b < LINE_BYTES; b++) l.data[8 * b +: 8] = bytes[k * LINE_BYTES + b];
        l.first = 1'b0;
        l.last = 1'b0;
        l.sb = 1'b1;
        line_q.push_back(l);
      end
    end
    for (int k = 0; k < nlines; k++) begin
      for (int b = 0; b < LINE_BYTES; b++) l.data[8 * b +: 8] = bytes[k * LINE_BYTES + b];
      l.first = (k == 0);
      l.last = (k == nlines - 1);
      l.sb = 1'b0;
      line_q.push_back(l);
    end

    // Expected element values
    elem = new[dim];
    for (int e = 0; e < dim; e++) begin
      case (fmt)
        FMT_FP32: begin
          for (int b = 0; b < 4; b++) x[8 * b +: 8] = bytes[ofs + 4 * e + b];
          x = canon(x);
        end
        FMT_FP16: x = ref_fp16({bytes[ofs + 2 * e + 1], bytes[ofs + 2 * e]});
        FMT_BF16: x = ref_bf16({bytes[ofs + 2 * e + 1], bytes[ofs + 2 * e]});
        default:  x = fadd(fmul(ref_int8(bytes[ofs + e]), scale), bias);
      endcase
      y = (mode == MODE_WSUM) ? fmul(weight, x) : x;
      elem[e] = y;
      if (is_nan(y)) nan_lanes++;
      if (y[30:23] == 0 && y[22:0] != 0) subnormal_lanes++;
      if (y == 32'h8000_0000) neg_zero_lanes++;
    end

    chunks = (dim + LANES - 1) / LANES;
    for (int j = 0; j < chunks; j++) begin
      c.data = '0;
      for (int i = 0; i < LANES; i++) begin
        if (j * LANES + i < dim) c.data[i * FP_W +: FP_W] = elem[j * LANES + i];
      end
      c.meta = meta;
      c.index = j;
      c.last = (j == chunks - 1);
      c.check_data = 1'b1;
      c.upd = 1'b0;
      c.state = '0;
      chunk_exp_q.push_back(c);
    end
    rows_sent++;
  endtask

  // ZERO rows give +0 elements, then weighted as any row
  task automatic add_zero(input int dim, input int mode);
    logic [31:0] weight;
    logic [RM_W-1:0] meta;
    line_t l;
    chunk_t c;
    int chunks;
    weight = rand_weight();
    meta = make_meta(KIND_ZERO, $urandom_range(0, 3), dim, mode, weight, $urandom_range(0, 15), 0);
    l.data = {16{$urandom}};
    l.meta = meta;
    l.first = 1'b1;
    l.last = 1'b1;
    l.sb = 1'b0;
    line_q.push_back(l);
    chunks = (dim + LANES - 1) / LANES;
    for (int j = 0; j < chunks; j++) begin
      c.data = '0;
      for (int i = 0; i < LANES; i++) begin
        if (j * LANES + i < dim) c.data[i * FP_W +: FP_W] = (mode == MODE_WSUM) ? fmul(weight, 32'd0) : 32'd0;
      end
      c.meta = meta;
      c.index = j;
      c.last = (j == chunks - 1);
      c.check_data = 1'b1;
      c.upd = 1'b0;
      c.state = '0;
      chunk_exp_q.push_back(c);
    end
  endtask

  task automatic add_marker(input int kind);
    logic [RM_W-1:0] meta;
    line_t l;
    chunk_t c;
    meta = make_meta(kind, $urandom_range(0, 3), 8 * $urandom_range(1, 64), $urandom_range(0, 3),
                     rand_fp32(), $urandom_range(0, 15), 0);
    l.data = {16{$urandom}};
    l.meta = meta;
    l.first = 1'b1;
    l.last = 1'b1;
    l.sb = 1'b0;
    line_q.push_back(l);
    c.data = '0;
    c.meta = meta;
    c.index = 0;
    c.last = 1'b1;
    c.check_data = 1'b0;
    c.upd = 1'b0;
    c.state = '0;
    chunk_exp_q.push_back(c);
  endtask

  // Gradient or update row: widened as a gather row of its format with no
  // weight, and for a UPD with a state word, the line holding the word first.
  // The word comes with every chunk exactly as stored.
  task automatic add_upd_row(input int kind, input int fmt, input int dim, input int skip, input bit state,
                             input int mode);
    logic [7:0]  bytes[];
    logic [31:0] x;
    logic [31:0] word;
    logic [RM_W-1:0] meta;
    int es;
    int data_bytes;
    int nlines;
    int ofs;
    int chunks;
    line_t l;
    chunk_t c;

    es = (fmt == FMT_FP32) ? 4 : 2;
    data_bytes = dim * es;
    ofs = skip * 4;
    nlines = (ofs + data_bytes + (state ? 4 : 0) + LINE_BYTES - 1) / LINE_BYTES;
    bytes = new[nlines * LINE_BYTES];
    foreach (bytes[k]) bytes[k] = $urandom;
    for (int e = 0; e < dim; e++) begin
      if (fmt == FMT_FP32) begin
        x = rand_fp32();
        for (int b = 0; b < 4; b++) bytes[ofs + 4 * e + b] = x[8 * b +: 8];
      end else begin
        x[15:0] = rand_half();
        bytes[ofs + 2 * e] = x[7:0];
        bytes[ofs + 2 * e + 1] = x[15:8];
      end
    end
    word = (state && $urandom_range(0, 3) == 0) ? rand_fp32() : $urandom;
    if (state) for (int b = 0; b < 4; b++) bytes[ofs + data_bytes + b] = word[8 * b +: 8];

    meta = make_meta(kind, fmt, dim, mode, rand_weight(), skip, nlines);
    meta[RM_UPD_BIT] = 1'b1;
    meta[RM_STATE_BIT] = state;
    meta[RM_ENT_LSB +: ENT_W] = $urandom;

    l.meta = meta;
    if (kind == KIND_UPD && state) begin
      int k;
      k = (ofs + data_bytes) / LINE_BYTES;
      for (int b = 0; b < LINE_BYTES; b++) l.data[8 * b +: 8] = bytes[k * LINE_BYTES + b];
      l.first = 1'b0;
      l.last = 1'b0;
      l.sb = 1'b1;
      line_q.push_back(l);
    end
    for (int k = 0; k < nlines; k++) begin
      for (int b = 0; b < LINE_BYTES; b++) l.data[8 * b +: 8] = bytes[k * LINE_BYTES + b];
      l.first = (k == 0);
      l.last = (k == nlines - 1);
      l.sb = 1'b0;
      line_q.push_back(l);
    end

    chunks = (dim + LANES - 1) / LANES;
    for (int j = 0; j < chunks; j++) begin
      c.data = '0;
      for (int i = 0; i < LANES && j * LANES + i < dim; i++) begin
        int e;
        e = j * LANES + i;
        case (fmt)
          FMT_FP32: begin
            for (int b = 0; b < 4; b++) x[8 * b +: 8] = bytes[ofs + 4 * e + b];
            x = canon(x);
          end
          FMT_FP16: x = ref_fp16({bytes[ofs + 2 * e + 1], bytes[ofs + 2 * e]});
          default:  x = ref_bf16({bytes[ofs + 2 * e + 1], bytes[ofs + 2 * e]});
        endcase
        c.data[i * FP_W +: FP_W] = x;
      end
      c.meta = meta;
      c.index = j;
      c.last = (j == chunks - 1);
      c.check_data = 1'b1;
      c.upd = 1'b1;
      c.state = (kind == KIND_UPD && state) ? word : '0;
      chunk_exp_q.push_back(c);
    end
    upd_rows_sent++;
  endtask

  // Items of an update job without data: a ZERO is dropped, a FAULT or END
  // goes to emp_upd as one item
  task automatic add_upd_marker(input int kind);
    logic [RM_W-1:0] meta;
    line_t l;
    chunk_t c;
    meta = make_meta(kind, $urandom_range(0, 2), 8 * $urandom_range(1, 64), $urandom_range(0, 2),
                     rand_fp32(), $urandom_range(0, 15), 0);
    meta[RM_UPD_BIT] = 1'b1;
    meta[RM_STATE_BIT] = $urandom_range(0, 1);
    l.data = {16{$urandom}};
    l.meta = meta;
    l.first = 1'b1;
    l.last = 1'b1;
    l.sb = 1'b0;
    line_q.push_back(l);
    if (kind == KIND_ZERO) begin
      zeros_dropped++;
      return;
    end
    c.data = '0;
    c.meta = meta;
    c.index = 0;
    c.last = 1'b1;
    c.check_data = 1'b1;
    c.upd = 1'b1;
    c.state = '0;
    chunk_exp_q.push_back(c);
  endtask

  // Line driver, chunk sink and checks

  int line_valid_pct;
  int chunk_ready_pct;
  int cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      rob_line_valid <= 1'b0;
      rob_line_data  <= '0;
      rob_line_meta  <= '0;
      rob_line_first <= 1'b0;
      rob_line_last  <= 1'b0;
      rob_line_sb    <= 1'b0;
    end else begin
      if (rob_line_valid && deq_line_ready) rob_line_valid <= 1'b0;
      if ((!rob_line_valid || deq_line_ready) && line_q.size() > 0 &&
          $urandom_range(0, 99) < line_valid_pct) begin
        line_t l;
        l = line_q.pop_front();
        rob_line_valid <= 1'b1;
        rob_line_data  <= l.data;
        rob_line_meta  <= l.meta;
        rob_line_first <= l.first;
        rob_line_last  <= l.last;
        rob_line_sb    <= l.sb;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      red_chunk_ready <= 1'b0;
      upd_chunk_ready <= 1'b0;
    end else begin
      red_chunk_ready <= ($urandom_range(0, 99) < chunk_ready_pct);
      upd_chunk_ready <= ($urandom_range(0, 99) < chunk_ready_pct);
      if (deq_chunk_valid && deq_uchunk_valid) $fatal(1, "chunk offered to both emp_red and emp_upd");
      if ((deq_chunk_valid && red_chunk_ready) || (deq_uchunk_valid && upd_chunk_ready)) begin
        chunk_t e;
        if (chunk_exp_q.size() == 0) $fatal(1, "unexpected chunk");
        e = chunk_exp_q.pop_front();
        if (deq_uchunk_valid != e.upd)
          $fatal(1, "chunk %0d went to %s", chunks_seen, deq_uchunk_valid ? "emp_upd" : "emp_red");
        if (e.upd && deq_chunk_state !== e.state)
          $fatal(1, "chunk %0d state word %h, expected %h", chunks_seen, deq_chunk_state, e.state);
        if (e.upd) upd_chunks_seen++;
        if (e.upd && e.state != 0) states_checked++;
        if (deq_chunk_meta !== e.meta) $fatal(1, "chunk %0d meta mismatch", chunks_seen);
        if (deq_chunk_index !== e.index[CHUNK_ID_W-1:0] || deq_chunk_last !== e.last)
          $fatal(1, "chunk %0d: index %0d last %b, expected %0d %b", chunks_seen, deq_chunk_index,
                 deq_chunk_last, e.index, e.last);
        if (e.check_data) begin
          for (int i = 0; i < LANES; i++) begin
            if (deq_chunk_data[i * FP_W +: FP_W] !== e.data[i * FP_W +: FP_W])
              $fatal(1, "chunk %0d (fmt %0d dim %0d skip %0d mode %0d index %0d) lane %0d: got %h expected %h",
                     chunks_seen, e.meta[RM_FMT_LSB +: FMT_W], e.meta[RM_DIM_LSB +: DIM_W],
                     e.meta[RM_SKIP_LSB +: 4], e.meta[RM_MODE_LSB +: MODE_W], e.index, i,
                     deq_chunk_data[i * FP_W +: FP_W], e.data[i * FP_W +: FP_W]);
          end
        end
        chunks_seen++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (deq_line_ready || deq_chunk_valid || deq_uchunk_valid)) $fatal(1, "handshake offered in reset");
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no completion after %0d cycles", cycle);
  end

  // Sequences

  task automatic wait_done();
    while (line_q.size() != 0 || chunk_exp_q.size() != 0 || rob_line_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    if (deq_chunk_valid || deq_uchunk_valid) $fatal(1, "extra chunk after drain");
  endtask

  task automatic set_rates(input int line_valid, input int chunk_ready);
    line_valid_pct = line_valid;
    chunk_ready_pct = chunk_ready;
  endtask

  function automatic int pick_mode();
    return ($urandom_range(0, 1) == 0) ? MODE_WSUM : $urandom_range(0, 3);
  endfunction

  int dims[4] = '{8, 24, 128, 512};
  int start_cycle;

  initial begin
    void'($urandom(32'h0DE0_0001));
    cycle = 0;
    set_rates(100, 100);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Reference spot checks
    if (ref_fp16(16'h0001) != 32'h3380_0000) $fatal(1, "fp16 model: smallest subnormal");
    if (ref_fp16(16'h3C00) != ONE) $fatal(1, "fp16 model: one");
    if (fmul(32'h0000_0001, 32'h3F00_0000) != 32'h0000_0000) $fatal(1, "mul model: tie to even");
    if (fmul(32'h0000_0003, 32'h3F00_0000) != 32'h0000_0002) $fatal(1, "mul model: round up to even");
    if (fadd(32'h8000_0000, 32'h0000_0000) != 32'h0000_0000) $fatal(1, "add model: signed zeros");
    if (fadd(32'h8000_0000, 32'h8000_0000) != 32'h8000_0000) $fatal(1, "add model: negative zeros");
    if (fmul(32'h7F7F_FFFF, 32'h4000_0000) != 32'h7F80_0000) $fatal(1, "mul model: overflow");
    if (fmul(32'h0080_0000, 32'h3F00_0000) != 32'h0040_0000) $fatal(1, "mul model: into subnormal");
    if (fmul(32'h3F80_0001, 32'h3F80_0001) != 32'h3F80_0002) $fatal(1, "mul model: rounding");
    if (fmul(32'h7F80_0000, 32'h0000_0000) != FP32_QNAN) $fatal(1, "mul model: inf times zero");
    if (fadd(32'h3F80_0000, 32'h3380_0000) != 32'h3F80_0000) $fatal(1, "add model: tie to even");

    // Every format at every 4-byte start offset, dims 8, 24, 128 and 512
    for (int fmt = 0; fmt < 4; fmt++) begin
      for (int skip = 0; skip < 16; skip++) begin
        foreach (dims[k]) add_row(fmt, dims[k], skip, pick_mode());
      end
    end
    wait_done();

    // A 72-byte stride walks the start offset through the line
    for (int idx = 0; idx < 16; idx++) begin
      add_row(FMT_FP16, 32, ((idx * 72) % LINE_BYTES) / 4, MODE_SUM);
      add_row(FMT_INT8, 64, ((idx * 72) % LINE_BYTES) / 4, MODE_WSUM);
    end
    // INT8 stride 76, dim 64, index 5: scale and bias span two lines
    add_row(FMT_INT8, 64, ((5 * 76) % LINE_BYTES) / 4, MODE_WSUM);
    wait_done();

    // ZERO rows and markers, weighted and not
    foreach (dims[k]) begin
      add_zero(dims[k], MODE_WSUM);
      add_zero(dims[k], MODE_SUM);
    end
    add_marker(KIND_EMPTY);
    add_marker(KIND_FAULT);
    add_marker(KIND_END);
    wait_done();

    // Full rate, no backpressure: one chunk per cycle for BF16
    start_cycle = cycle;
    for (int k = 0; k < 64; k++) add_row(FMT_BF16, 128, 0, MODE_WSUM);
    wait_done();
    $display("64 BF16 dim-128 rows (256 chunks) took %0d cycles", cycle - start_cycle - 20);

    // Update items: gradients and rows of every update format at every start
    // offset, the state word with each chunk, no weight, ZERO items dropped
    for (int fmt = 0; fmt < 3; fmt++) begin
      for (int skip = 0; skip < 16; skip++) begin
        foreach (dims[k]) add_upd_row(KIND_UPD, fmt, dims[k], skip, 1'b1, pick_mode());
        add_upd_row(KIND_UPD, fmt, 8 * $urandom_range(1, 64), skip, 1'b0, MODE_WSUM);
        add_upd_row(KIND_GRAD, FMT_GRAD, 8 * $urandom_range(1, 64), skip, 1'b0, pick_mode());
        add_upd_marker(KIND_ZERO);
      end
    end
    // The state word alone at the start of the row's last line
    add_upd_row(KIND_UPD, FMT_FP32, 16, 0, 1'b1, MODE_WSUM);
    add_upd_row(KIND_UPD, FMT_BF16, 8, 12, 1'b1, MODE_SUM);
    add_upd_row(KIND_UPD, FMT_FP16, 40, 12, 1'b1, MODE_MEAN);
    add_upd_row(KIND_UPD, FMT_FP32, 512, 0, 1'b1, MODE_SUM);
    add_upd_row(KIND_UPD, FMT_FP32, 512, 15, 1'b1, MODE_SUM);
    add_upd_marker(KIND_ZERO);
    add_upd_marker(KIND_FAULT);
    add_upd_marker(KIND_ZERO);
    add_upd_marker(KIND_END);
    wait_done();

    // Gathers and update items interleaved at full rate: FP32 update rows at
    // one line per cycle
    start_cycle = cycle;
    for (int k = 0; k < 32; k++) begin
      add_row(FMT_BF16, 128, 0, MODE_WSUM);
      add_upd_row(KIND_UPD, FMT_FP32, 64, 0, 1'b0, MODE_SUM);
    end
    wait_done();
    $display("32 BF16 dim-128 rows and 32 FP32 dim-64 update rows (256 chunks) took %0d cycles",
             cycle - start_cycle - 20);

    // Random mix with backpressure on both sides
    set_rates(70, 60);
    for (int k = 0; k < NUM_RANDOM_ROWS; k++) begin
      case ($urandom_range(0, 19))
        0: add_zero(8 * $urandom_range(1, 64), pick_mode());
        1: add_marker($urandom_range(KIND_EMPTY, KIND_END));
        2: add_upd_marker($urandom_range(0, 1) ? KIND_ZERO : $urandom_range(KIND_FAULT, KIND_END));
        3: add_upd_row(KIND_GRAD, FMT_GRAD, 8 * $urandom_range(1, 64), $urandom_range(0, 15), 1'b0, pick_mode());
        4, 5, 6: add_upd_row(KIND_UPD, $urandom_range(0, 2), 8 * $urandom_range(1, 64), $urandom_range(0, 15),
                             $urandom_range(0, 1), pick_mode());
        default: add_row($urandom_range(0, 3), 8 * $urandom_range(1, 64), $urandom_range(0, 15), pick_mode());
      endcase
    end
    wait_done();

    // Slow consumer
    set_rates(100, 10);
    for (int k = 0; k < NUM_RANDOM_ROWS / 5; k++) add_row($urandom_range(0, 3), 8 * $urandom_range(1, 64),
                                                           $urandom_range(0, 15), pick_mode());
    wait_done();

    // Reset in the middle of traffic, then a row in the first cycle after reset
    set_rates(80, 70);
    for (int k = 0; k < 200; k++) add_row($urandom_range(0, 3), 8 * $urandom_range(1, 64), $urandom_range(0, 15), pick_mode());
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    line_q.delete();
    chunk_exp_q.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    add_row(FMT_INT8, 24, 15, MODE_WSUM);
    for (int k = 0; k < 300; k++) add_row($urandom_range(0, 3), 8 * $urandom_range(1, 64), $urandom_range(0, 15), pick_mode());
    wait_done();

    $display("%0d rows, %0d chunks, %0d NaN, %0d subnormal and %0d -0 lanes checked",
             rows_sent, chunks_seen, nan_lanes, subnormal_lanes, neg_zero_lanes);
    $display("%0d update rows, %0d chunks to emp_upd, %0d state words, %0d ZERO items dropped",
             upd_rows_sent, upd_chunks_seen, states_checked, zeros_dropped);
    $display("TEST PASSED");
    $finish;
  end

endmodule
