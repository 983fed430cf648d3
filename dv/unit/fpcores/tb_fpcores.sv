// FP32 add, multiply, INT8 scale, reciprocal and square root cores against double-precision references.
module tb_fpcores;

  localparam int ADD_LAT = 4;
  localparam int MUL_LAT = 3;
  localparam int RECIP_LAT = 28;
  localparam int SQRT_LAT = 27;
  localparam int RCP_LAT = 28;
  localparam int NUM_RANDOM = 200000;
  localparam int WATCHDOG = 400000;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic        in_valid;
  logic [31:0] op_a;
  logic [31:0] op_b;
  logic [23:0] op_len;
  logic        add_valid;
  logic        mul_valid;
  logic        i8mul_valid;
  logic        recip_valid;
  logic        sqrt_valid;
  logic        rcp_valid;
  logic [31:0] add_sum;
  logic [31:0] mul_prod;
  logic [31:0] i8mul_prod;
  logic [31:0] recip_out;
  logic [31:0] sqrt_out;
  logic [31:0] rcp_out;

  emp_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (op_a),
      .b        (op_b),
      .out_valid(add_valid),
      .sum      (add_sum)
  );

  emp_fp32_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (op_a),
      .b        (op_b),
      .out_valid(mul_valid),
      .prod     (mul_prod)
  );

  // The INT8 scale core takes the low byte of a as q
  emp_i8f32_mul u_i8mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .q        (op_a[7:0]),
      .b        (op_b),
      .out_valid(i8mul_valid),
      .prod     (i8mul_prod)
  );

  emp_fp32_recip #(
      .LATENCY(RECIP_LAT)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .len      (op_len),
      .out_valid(recip_valid),
      .recip    (recip_out)
  );

  // Square root and general reciprocal take a
  emp_fp32_sqrt u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (op_a),
      .out_valid(sqrt_valid),
      .root     (sqrt_out)
  );

  emp_fp32_rcp u_rcp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (op_a),
      .out_valid(rcp_valid),
      .recip    (rcp_out)
  );

  // Reference conversions
  function automatic bit is_nan(logic [31:0] f);
    return (f[30:23] == 8'hFF) && (f[22:0] != 0);
  endfunction

  function automatic bit is_inf(logic [31:0] f);
    return (f[30:23] == 8'hFF) && (f[22:0] == 0);
  endfunction

  // Exact widening to a double, built bit by bit
  function automatic real to_real(logic [31:0] f);
    logic [63:0] bits;
    logic [51:0] frac;
    int top;
    bits = {f[31], 63'b0};
    if (f[30:23] != 0) begin
      bits[62:52] = 11'(int'(f[30:23]) - 127 + 1023);
      bits[51:29] = f[22:0];
    end else if (f[22:0] != 0) begin
      top = 0;
      for (int i = 0; i < 23; i++) if (f[i]) top = i;
      frac = 52'(f[22:0]) << (52 - top);
      bits[62:52] = 11'(top - 149 + 1023);
      bits[51:0] = frac;
    end
    return $bitstoreal(bits);
  endfunction

  // Round a double to binary32, nearest even, keeping subnormals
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

  function automatic logic [31:0] ref_add(logic [31:0] a, logic [31:0] b);
    if (is_nan(a) || is_nan(b)) return QNAN;
    if (is_inf(a) && is_inf(b)) return (a[31] == b[31]) ? a : QNAN;
    if (is_inf(a)) return a;
    if (is_inf(b)) return b;
    return to_fp32(to_real(a) + to_real(b));
  endfunction

  function automatic logic [31:0] ref_mul(logic [31:0] a, logic [31:0] b);
    bit a_zero = (a[30:0] == 0);
    bit b_zero = (b[30:0] == 0);
    if (is_nan(a) || is_nan(b)) return QNAN;
    if ((is_inf(a) && b_zero) || (is_inf(b) && a_zero)) return QNAN;
    if (is_inf(a) || is_inf(b)) return {a[31] ^ b[31], 31'h7F80_0000};
    return to_fp32(to_real(a) * to_real(b));
  endfunction

  // q times b is exact in a double, so one rounding to binary32 is RN(q * b)
  function automatic logic [31:0] ref_i8mul(logic [7:0] q, logic [31:0] b);
    if (is_nan(b)) return QNAN;
    if (is_inf(b) && q == 0) return QNAN;
    if (is_inf(b)) return {q[7] ^ b[31], 31'h7F80_0000};
    return to_fp32(real'($signed(q)) * to_real(b));
  endfunction

  function automatic logic [31:0] ref_recip(logic [23:0] n);
    return to_fp32(1.0 / real'(n));
  endfunction

  // A double result rounded again to binary32 is still correctly rounded for
  // square root and division, because 53 >= 2 * 24 + 2
  function automatic logic [31:0] ref_sqrt(logic [31:0] a);
    if (a[30:0] == 0) return a;
    if (is_nan(a) || a[31]) return QNAN;
    if (is_inf(a)) return a;
    return to_fp32($sqrt(to_real(a)));
  endfunction

  function automatic logic [31:0] ref_rcp(logic [31:0] a);
    if (is_nan(a)) return QNAN;
    if (a[30:0] == 0) return {a[31], 31'h7F80_0000};
    if (is_inf(a)) return {a[31], 31'h0};
    return to_fp32(1.0 / to_real(a));
  endfunction

  // Operand generators
  logic [31:0] corners[$] = '{
      32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h8000_0001, 32'h007F_FFFF,
      32'h807F_FFFF, 32'h0080_0000, 32'h8080_0000, 32'h7F7F_FFFF, 32'hFF7F_FFFF,
      32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001, 32'hFFFF_FFFF,
      32'h3F80_0000, 32'hBF80_0000, 32'h3F80_0001, 32'h3FFF_FFFF, 32'h4B80_0000,
      32'h3400_0000, 32'h3380_0000, 32'h3380_0001, 32'h0040_0000, 32'h0000_0003,
      32'h1F80_0000, 32'h2000_0000, 32'h5F80_0000, 32'h6000_0000, 32'h0080_0001
  };

  function automatic logic [31:0] pick_operand(logic [31:0] other);
    logic [31:0] value;
    int kind = $urandom_range(0, 9);
    value = $urandom;
    case (kind)
      0: value = corners[$urandom_range(0, corners.size() - 1)];
      1: value[30:23] = 8'h00;
      2: value[30:23] = other[30:23] + 8'($urandom_range(0, 4)) - 8'd2;
      3: value = other ^ 32'h8000_0000 ^ 32'($urandom_range(0, 3));
      4: value[30:23] = other[30:23] - 8'($urandom_range(20, 30));
      5: value[30:23] = 8'($urandom_range(100, 154));
      6: value[22:0] = (value[0]) ? 23'h7F_FFFF : 23'h0;
      default: ;
    endcase
    return value;
  endfunction

  function automatic logic [23:0] pick_len();
    int kind = $urandom_range(0, 5);
    case (kind)
      0: return 24'($urandom_range(1, 64));
      1: return 24'(1) << $urandom_range(0, 23);
      2: return (24'(1) << $urandom_range(1, 23)) + 24'($urandom_range(0, 2)) - 24'd1;
      3: return 24'hFF_FFFF - 24'($urandom_range(0, 3));
      default: return (24'($urandom) == 0) ? 24'd1 : 24'($urandom);
    endcase
  endfunction

  // Expected results with their issue cycle
  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [23:0] len;
    longint      cycle;
  } stim_t;

  stim_t  add_expect[$];
  stim_t  mul_expect[$];
  stim_t  i8mul_expect[$];
  stim_t  recip_expect[$];
  stim_t  sqrt_expect[$];
  stim_t  rcp_expect[$];
  longint cycle = 0;
  int     checked_add = 0;
  int     checked_mul = 0;
  int     checked_i8mul = 0;
  int     checked_recip = 0;
  int     checked_sqrt = 0;
  int     checked_rcp = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // Checkers
  always @(posedge clk) begin
    if (rst_n) begin
      if (add_valid) begin
        stim_t s;
        logic [31:0] want;
        if (add_expect.size() == 0) $fatal(1, "add: unexpected out_valid");
        s = add_expect.pop_front();
        want = ref_add(s.a, s.b);
        if (cycle != s.cycle + ADD_LAT) $fatal(1, "add: latency %0d", cycle - s.cycle);
        if (add_sum !== want) $fatal(1, "add %h + %h: got %h want %h", s.a, s.b, add_sum, want);
        checked_add++;
      end
      if (mul_valid) begin
        stim_t s;
        logic [31:0] want;
        if (mul_expect.size() == 0) $fatal(1, "mul: unexpected out_valid");
        s = mul_expect.pop_front();
        want = ref_mul(s.a, s.b);
        if (cycle != s.cycle + MUL_LAT) $fatal(1, "mul: latency %0d", cycle - s.cycle);
        if (mul_prod !== want) $fatal(1, "mul %h * %h: got %h want %h", s.a, s.b, mul_prod, want);
        checked_mul++;
      end
      if (i8mul_valid) begin
        stim_t s;
        logic [31:0] want;
        if (i8mul_expect.size() == 0) $fatal(1, "i8mul: unexpected out_valid");
        s = i8mul_expect.pop_front();
        want = ref_i8mul(s.a[7:0], s.b);
        if (cycle != s.cycle + MUL_LAT) $fatal(1, "i8mul: latency %0d", cycle - s.cycle);
        if (i8mul_prod !== want) $fatal(1, "i8mul %0d * %h: got %h want %h", $signed(s.a[7:0]), s.b, i8mul_prod, want);
        checked_i8mul++;
      end
      if (recip_valid) begin
        stim_t s;
        logic [31:0] want;
        if (recip_expect.size() == 0) $fatal(1, "recip: unexpected out_valid");
        s = recip_expect.pop_front();
        want = ref_recip(s.len);
        if (cycle != s.cycle + RECIP_LAT) $fatal(1, "recip: latency %0d", cycle - s.cycle);
        if (recip_out !== want) $fatal(1, "recip 1/%0d: got %h want %h", s.len, recip_out, want);
        checked_recip++;
      end
      if (sqrt_valid) begin
        stim_t s;
        logic [31:0] want;
        if (sqrt_expect.size() == 0) $fatal(1, "sqrt: unexpected out_valid");
        s = sqrt_expect.pop_front();
        want = ref_sqrt(s.a);
        if (cycle != s.cycle + SQRT_LAT) $fatal(1, "sqrt: latency %0d", cycle - s.cycle);
        if (sqrt_out !== want) $fatal(1, "sqrt %h: got %h want %h", s.a, sqrt_out, want);
        checked_sqrt++;
      end
      if (rcp_valid) begin
        stim_t s;
        logic [31:0] want;
        if (rcp_expect.size() == 0) $fatal(1, "rcp: unexpected out_valid");
        s = rcp_expect.pop_front();
        want = ref_rcp(s.a);
        if (cycle != s.cycle + RCP_LAT) $fatal(1, "rcp: latency %0d", cycle - s.cycle);
        if (rcp_out !== want) $fatal(1, "rcp 1/%h: got %h want %h", s.a, rcp_out, want);
        checked_rcp++;
      end
    end
  end

  task automatic drive(logic [31:0] a, logic [31:0] b, logic [23:0] n);
    stim_t s;
    @(negedge clk);
    in_valid = 1'b1;
    op_a = a;
    op_b = b;
    op_len = n;
    s.a = a;
    s.b = b;
    s.len = n;
    s.cycle = cycle;
    add_expect.push_back(s);
    mul_expect.push_back(s);
    i8mul_expect.push_back(s);
    if (n != 0) recip_expect.push_back(s);
    sqrt_expect.push_back(s);
    rcp_expect.push_back(s);
    @(posedge clk);
    #1 in_valid = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      op_a = $urandom;
      op_b = $urandom;
      op_len = $urandom;
    end
  endtask

  task automatic drain();
    wait (add_expect.size() == 0 && mul_expect.size() == 0 && i8mul_expect.size() == 0 &&
          recip_expect.size() == 0 && sqrt_expect.size() == 0 && rcp_expect.size() == 0);
  endtask

  initial begin
    process::self().srandom(32'h5EED_0F01);
    in_valid = 1'b0;
    op_a = 0;
    op_b = 0;
    op_len = 1;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Every pair of corner values
    foreach (corners[i]) begin
      foreach (corners[j]) begin
        drive(corners[i], corners[j], 24'(i * 31 + j + 1));
      end
    end

    // Ties and exact cancellation
    drive(32'h3F80_0000, 32'h3380_0000, 24'd3);
    drive(32'h3F80_0001, 32'h3380_0000, 24'd5);
    drive(32'h3F80_0000, 32'hB380_0000, 24'd7);
    drive(32'h4B00_0000, 32'h3F00_0000, 24'd6);
    drive(32'h4B00_0001, 32'h3F00_0000, 24'd12);
    drive(32'h4049_0FDB, 32'hC049_0FDB, 24'd9);
    drive(32'h8000_0000, 32'h8000_0000, 24'd11);
    drive(32'h0000_0001, 32'h8000_0001, 24'd13);
    drive(32'h3F00_0001, 32'h0080_0000, 24'd15);
    drive(32'h3EFF_FFFF, 32'h0080_0000, 24'd17);
    drive(32'h3F40_0000, 32'h0080_0001, 24'd19);
    idle(40);
    drain();

    // Every q against every corner and against random scales
    for (int q = 0; q < 256; q++) begin
      foreach (corners[j]) drive(32'(q), corners[j], 24'(q + j + 1));
      repeat (8) drive(32'(q), pick_operand($urandom), 24'(q + 1));
    end
    idle(40);
    drain();

    // Every length from 1 to 4096
    for (int n = 1; n <= 4096; n++) begin
      drive(pick_operand($urandom), pick_operand($urandom), 24'(n));
    end
    idle(40);
    drain();

    // Every exponent of both signs with edge and random significands
    for (int e = 0; e < 256; e++) begin
      for (int k = 0; k < 12; k++) begin
        logic [31:0] a;
        a = {1'($urandom), 8'(e), 23'($urandom)};
        if (k == 0) a[22:0] = 0;
        if (k == 1) a[22:0] = 23'h7F_FFFF;
        if (k == 2) a[22:0] = 23'd1;
        drive(a, pick_operand(a), pick_len());
      end
    end
    idle(40);
    drain();

    // Random stream with gaps
    for (int k = 0; k < NUM_RANDOM; k++) begin
      logic [31:0] a;
      a = pick_operand($urandom);
      drive(a, pick_operand(a), pick_len());
      if ($urandom_range(0, 9) == 0) idle($urandom_range(1, 3));

      // Reset in mid-traffic drops everything in flight
      if (k == NUM_RANDOM / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        add_expect.delete();
        mul_expect.delete();
        i8mul_expect.delete();
        recip_expect.delete();
        sqrt_expect.delete();
        rcp_expect.delete();
        idle(3);
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    idle(40);
    drain();

    if (checked_add < NUM_RANDOM / 2 || checked_i8mul < NUM_RANDOM / 2 || checked_recip < NUM_RANDOM / 2 ||
        checked_sqrt < NUM_RANDOM / 2 || checked_rcp < NUM_RANDOM / 2)
      $fatal(1, "too few results checked");
    $display("checked add %0d mul %0d i8mul %0d recip %0d sqrt %0d rcp %0d", checked_add, checked_mul,
             checked_i8mul, checked_recip, checked_sqrt, checked_rcp);
    $display("TEST PASSED");
    $finish;
  end

endmodule
