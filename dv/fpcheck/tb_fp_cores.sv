// Vector harness for the FP32 adder, multiplier, INT8 scale multiplier, reciprocal and square root cores
module tb_fp_cores;

  parameter int RECIP_LATENCY = 28;

  localparam int ADD_LATENCY = 4;
  localparam int MUL_LATENCY = 3;
  localparam int SQRT_LATENCY = 27;
  localparam int RCP_LATENCY = 28;
  localparam int MAX_LATENCY = 32;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RESET_CYCLES = 3;
  localparam int IDLE_PERCENT = 10;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Vectors
  logic [31:0] add_a_vec[$];
  logic [31:0] add_b_vec[$];
  logic [31:0] add_want_vec[$];
  logic [31:0] mul_a_vec[$];
  logic [31:0] mul_b_vec[$];
  logic [31:0] mul_want_vec[$];
  logic [7:0]  i8mul_q_vec[$];
  logic [31:0] i8mul_b_vec[$];
  logic [31:0] i8mul_want_vec[$];
  logic [23:0] recip_len_vec[$];
  logic [31:0] recip_want_vec[$];
  logic [31:0] sqrt_a_vec[$];
  logic [31:0] sqrt_want_vec[$];
  logic [31:0] rcp_a_vec[$];
  logic [31:0] rcp_want_vec[$];

  // Adder
  logic        add_in_valid;
  logic [31:0] add_a;
  logic [31:0] add_b;
  wire         add_out_valid;
  wire  [31:0] add_sum;

  emp_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .a        (add_a),
      .b        (add_b),
      .out_valid(add_out_valid),
      .sum      (add_sum)
  );

  // Multiplier
  logic        mul_in_valid;
  logic [31:0] mul_a;
  logic [31:0] mul_b;
  wire         mul_out_valid;
  wire  [31:0] mul_prod;

  emp_fp32_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_out_valid),
      .prod     (mul_prod)
  );

  // INT8 scale multiplier
  logic        i8mul_in_valid;
  logic [7:0]  i8mul_q;
  logic [31:0] i8mul_b;
  wire         i8mul_out_valid;
  wire  [31:0] i8mul_prod;

  emp_i8f32_mul u_i8mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (i8mul_in_valid),
      .q        (i8mul_q),
      .b        (i8mul_b),
      .out_valid(i8mul_out_valid),
      .prod     (i8mul_prod)
  );

  // Reciprocal
  logic        recip_in_valid;
  logic [23:0] recip_len;
  wire         recip_out_valid;
  wire  [31:0] recip_value;

  emp_fp32_recip #(
      .LATENCY(RECIP_LATENCY)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .len      (recip_len),
      .out_valid(recip_out_valid),
      .recip    (recip_value)
  );

  // Square root
  logic        sqrt_in_valid;
  logic [31:0] sqrt_a;
  wire         sqrt_out_valid;
  wire  [31:0] sqrt_root;

  emp_fp32_sqrt u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sqrt_in_valid),
      .a        (sqrt_a),
      .out_valid(sqrt_out_valid),
      .root     (sqrt_root)
  );

  // General reciprocal
  logic        rcp_in_valid;
  logic [31:0] rcp_a;
  wire         rcp_out_valid;
  wire  [31:0] rcp_value;

  emp_fp32_rcp u_rcp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rcp_in_valid),
      .a        (rcp_a),
      .out_valid(rcp_out_valid),
      .recip    (rcp_value)
  );

  // Scoreboard state
  int add_next;
  int mul_next;
  int i8mul_next;
  int recip_next;
  int sqrt_next;
  int rcp_next;
  int add_pending[$];
  int mul_pending[$];
  int i8mul_pending[$];
  int recip_pending[$];
  int sqrt_pending[$];
  int rcp_pending[$];
  logic [MAX_LATENCY-1:0] add_history;
  logic [MAX_LATENCY-1:0] mul_history;
  logic [MAX_LATENCY-1:0] i8mul_history;
  logic [MAX_LATENCY-1:0] recip_history;
  logic [MAX_LATENCY-1:0] sqrt_history;
  logic [MAX_LATENCY-1:0] rcp_history;
  int add_checked;
  int mul_checked;
  int i8mul_checked;
  int recip_checked;
  int sqrt_checked;
  int rcp_checked;
  int cycle;
  int reset_at[2];
  int reset_count;

  task automatic load_vectors(input string dir);
    int fd;
    logic [31:0] x;
    logic [31:0] y;
    logic [31:0] z;

    fd = $fopen({dir, "/fp_add.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fp_add.hex", dir);
    while ($fscanf(fd, "%h %h %h", x, y, z) == 3) begin
      add_a_vec.push_back(x);
      add_b_vec.push_back(y);
      add_want_vec.push_back(z);
    end
    $fclose(fd);

    fd = $fopen({dir, "/fp_mul.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fp_mul.hex", dir);
    while ($fscanf(fd, "%h %h %h", x, y, z) == 3) begin
      mul_a_vec.push_back(x);
      mul_b_vec.push_back(y);
      mul_want_vec.push_back(z);
    end
    $fclose(fd);

    fd = $fopen({dir, "/fp_i8mul.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fp_i8mul.hex", dir);
    while ($fscanf(fd, "%h %h %h", x, y, z) == 3) begin
      i8mul_q_vec.push_back(x[7:0]);
      i8mul_b_vec.push_back(y);
      i8mul_want_vec.push_back(z);
    end
    $fclose(fd);

    fd = $fopen({dir, "/fp_recip.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fp_recip.hex", dir);
    while ($fscanf(fd, "%h %h", x, z) == 2) begin
      recip_len_vec.push_back(x[23:0]);
      recip_want_vec.push_back(z);
    end
    $fclose(fd);

    fd = $fopen({dir, "/fp_sqrt.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fp_sqrt.hex", dir);
    while ($fscanf(fd, "%h %h", x, z) == 2) begin
      sqrt_a_vec.push_back(x);
      sqrt_want_vec.push_back(z);
    end
    $fclose(fd);

    fd = $fopen({dir, "/fp_rcp.hex"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/fp_rcp.hex", dir);
    while ($fscanf(fd, "%h %h", x, z) == 2) begin
      rcp_a_vec.push_back(x);
      rcp_want_vec.push_back(z);
    end
    $fclose(fd);

    if (add_a_vec.size() == 0 || mul_a_vec.size() == 0 || i8mul_q_vec.size() == 0 || recip_len_vec.size() == 0 ||
        sqrt_a_vec.size() == 0 || rcp_a_vec.size() == 0)
      $fatal(1, "empty vector file");
  endtask

  function automatic bit issue_now();
    return ($urandom_range(99) >= IDLE_PERCENT);
  endfunction

  initial begin
    string dir;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "missing +vectors=DIR");
    void'($urandom(1));
    load_vectors(dir);
    if (RECIP_LATENCY > MAX_LATENCY || ADD_LATENCY > MAX_LATENCY || MUL_LATENCY > MAX_LATENCY ||
        SQRT_LATENCY > MAX_LATENCY || RCP_LATENCY > MAX_LATENCY)
      $fatal(1, "latency above the harness limit");

    add_next      = 0;
    mul_next      = 0;
    i8mul_next    = 0;
    recip_next    = 0;
    sqrt_next     = 0;
    rcp_next      = 0;
    add_checked   = 0;
    mul_checked   = 0;
    i8mul_checked = 0;
    recip_checked = 0;
    sqrt_checked  = 0;
    rcp_checked   = 0;
    add_history   = '0;
    mul_history   = '0;
    i8mul_history = '0;
    recip_history = '0;
    sqrt_history  = '0;
    rcp_history   = '0;
    cycle         = 0;
    reset_count   = 0;
    reset_at[0]   = add_a_vec.size() / 3;
    reset_at[1]   = (2 * add_a_vec.size()) / 3;

    add_in_valid   = 1'b0;
    mul_in_valid   = 1'b0;
    i8mul_in_valid = 1'b0;
    recip_in_valid = 1'b0;
    sqrt_in_valid  = 1'b0;
    rcp_in_valid   = 1'b0;
    add_a          = '0;
    add_b          = '0;
    mul_a          = '0;
    mul_b          = '0;
    i8mul_q        = '0;
    i8mul_b        = '0;
    recip_len      = '0;
    sqrt_a         = '0;
    rcp_a          = '0;
    rst_n          = 1'b1;

    // Drop reset between edges, so it is a real asynchronous assertion
    @(negedge clk);
    rst_n = 1'b0;
    forever begin
      @(posedge clk);
      step();
    end
  end

  // Checks on the outputs of the cycle that just ended, then the next inputs
  task automatic step();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);

    if (!rst_n) begin
      if (add_out_valid || mul_out_valid || i8mul_out_valid || recip_out_valid || sqrt_out_valid || rcp_out_valid)
        $fatal(1, "out_valid high in reset (add %b mul %b i8mul %b recip %b sqrt %b rcp %b)", add_out_valid,
               mul_out_valid, i8mul_out_valid, recip_out_valid, sqrt_out_valid, rcp_out_valid);

      // Rewind so the vectors lost in flight are issued again
      if (add_pending.size() != 0) add_next = add_pending[0];
      if (mul_pending.size() != 0) mul_next = mul_pending[0];
      if (i8mul_pending.size() != 0) i8mul_next = i8mul_pending[0];
      if (recip_pending.size() != 0) recip_next = recip_pending[0];
      if (sqrt_pending.size() != 0) sqrt_next = sqrt_pending[0];
      if (rcp_pending.size() != 0) rcp_next = rcp_pending[0];
      add_pending.delete();
      mul_pending.delete();
      i8mul_pending.delete();
      recip_pending.delete();
      sqrt_pending.delete();
      rcp_pending.delete();
      add_history   = '0;
      mul_history   = '0;
      i8mul_history = '0;
      recip_history = '0;
      sqrt_history  = '0;
      rcp_history   = '0;
    end else begin
      // Adder
      if (add_out_valid !== add_history[ADD_LATENCY-1])
        $fatal(1, "adder out_valid %b, expected %b at cycle %0d", add_out_valid,
               add_history[ADD_LATENCY-1], cycle);
      if (add_out_valid) begin
        int i;
        i = add_pending.pop_front();
        if (add_sum !== add_want_vec[i])
          $fatal(1, "adder %08h + %08h gave %08h, expected %08h", add_a_vec[i], add_b_vec[i], add_sum,
                 add_want_vec[i]);
        add_checked++;
      end
      add_history = {add_history[MAX_LATENCY-2:0], add_in_valid};
      if (add_in_valid) add_pending.push_back(add_next - 1);

      // Multiplier
      if (mul_out_valid !== mul_history[MUL_LATENCY-1])
        $fatal(1, "multiplier out_valid %b, expected %b at cycle %0d", mul_out_valid,
               mul_history[MUL_LATENCY-1], cycle);
      if (mul_out_valid) begin
        int i;
        i = mul_pending.pop_front();
        if (mul_prod !== mul_want_vec[i])
          $fatal(1, "multiplier %08h * %08h gave %08h, expected %08h", mul_a_vec[i], mul_b_vec[i],
                 mul_prod, mul_want_vec[i]);
        mul_checked++;
      end
      mul_history = {mul_history[MAX_LATENCY-2:0], mul_in_valid};
      if (mul_in_valid) mul_pending.push_back(mul_next - 1);

      // INT8 scale multiplier
      if (i8mul_out_valid !== i8mul_history[MUL_LATENCY-1])
        $fatal(1, "INT8 multiplier out_valid %b, expected %b at cycle %0d", i8mul_out_valid,
               i8mul_history[MUL_LATENCY-1], cycle);
      if (i8mul_out_valid) begin
        int i;
        i = i8mul_pending.pop_front();
        if (i8mul_prod !== i8mul_want_vec[i])
          $fatal(1, "INT8 multiplier %0d * %08h gave %08h, expected %08h", $signed(i8mul_q_vec[i]), i8mul_b_vec[i],
                 i8mul_prod, i8mul_want_vec[i]);
        i8mul_checked++;
      end
      i8mul_history = {i8mul_history[MAX_LATENCY-2:0], i8mul_in_valid};
      if (i8mul_in_valid) i8mul_pending.push_back(i8mul_next - 1);

      // Reciprocal
      if (recip_out_valid !== recip_history[RECIP_LATENCY-1])
        $fatal(1, "reciprocal out_valid %b, expected %b at cycle %0d", recip_out_valid,
               recip_history[RECIP_LATENCY-1], cycle);
      if (recip_out_valid) begin
        int i;
        i = recip_pending.pop_front();
        if (recip_value !== recip_want_vec[i])
          $fatal(1, "reciprocal of %0d gave %08h, expected %08h", recip_len_vec[i], recip_value,
                 recip_want_vec[i]);
        recip_checked++;
      end
      recip_history = {recip_history[MAX_LATENCY-2:0], recip_in_valid};
      if (recip_in_valid) recip_pending.push_back(recip_next - 1);

      // Square root
      if (sqrt_out_valid !== sqrt_history[SQRT_LATENCY-1])
        $fatal(1, "square root out_valid %b, expected %b at cycle %0d", sqrt_out_valid,
               sqrt_history[SQRT_LATENCY-1], cycle);
      if (sqrt_out_valid) begin
        int i;
        i = sqrt_pending.pop_front();
        if (sqrt_root !== sqrt_want_vec[i])
          $fatal(1, "square root of %08h gave %08h, expected %08h", sqrt_a_vec[i], sqrt_root, sqrt_want_vec[i]);
        sqrt_checked++;
      end
      sqrt_history = {sqrt_history[MAX_LATENCY-2:0], sqrt_in_valid};
      if (sqrt_in_valid) sqrt_pending.push_back(sqrt_next - 1);

      // General reciprocal
      if (rcp_out_valid !== rcp_history[RCP_LATENCY-1])
        $fatal(1, "general reciprocal out_valid %b, expected %b at cycle %0d", rcp_out_valid,
               rcp_history[RCP_LATENCY-1], cycle);
      if (rcp_out_valid) begin
        int i;
        i = rcp_pending.pop_front();
        if (rcp_value !== rcp_want_vec[i])
          $fatal(1, "general reciprocal of %08h gave %08h, expected %08h", rcp_a_vec[i], rcp_value, rcp_want_vec[i]);
        rcp_checked++;
      end
      rcp_history = {rcp_history[MAX_LATENCY-2:0], rcp_in_valid};
      if (rcp_in_valid) rcp_pending.push_back(rcp_next - 1);
    end

    // Reset twice in mid-stream
    if (reset_count < 2 && rst_n && add_next >= reset_at[reset_count] && add_pending.size() > 1) begin
      rst_n <= 1'b0;
      reset_count++;
      add_in_valid <= 1'b0;
      mul_in_valid <= 1'b0;
      i8mul_in_valid <= 1'b0;
      recip_in_valid <= 1'b0;
      sqrt_in_valid <= 1'b0;
      rcp_in_valid <= 1'b0;
    end else if (!rst_n) begin
      if ($urandom_range(RESET_CYCLES) == 0) rst_n <= 1'b1;
      add_in_valid <= 1'b0;
      mul_in_valid <= 1'b0;
      i8mul_in_valid <= 1'b0;
      recip_in_valid <= 1'b0;
      sqrt_in_valid <= 1'b0;
      rcp_in_valid <= 1'b0;
    end else begin
      // Next inputs, with idle cycles and junk operands between
      add_a <= $urandom();
      add_b <= $urandom();
      mul_a <= $urandom();
      mul_b <= $urandom();
      i8mul_q <= 8'($urandom());
      i8mul_b <= $urandom();
      recip_len <= 24'($urandom());
      sqrt_a <= $urandom();
      rcp_a <= $urandom();
      add_in_valid <= 1'b0;
      mul_in_valid <= 1'b0;
      i8mul_in_valid <= 1'b0;
      recip_in_valid <= 1'b0;
      sqrt_in_valid <= 1'b0;
      rcp_in_valid <= 1'b0;
      if (add_next < add_a_vec.size() && issue_now()) begin
        add_a <= add_a_vec[add_next];
        add_b <= add_b_vec[add_next];
        add_in_valid <= 1'b1;
        add_next++;
      end
      if (mul_next < mul_a_vec.size() && issue_now()) begin
        mul_a <= mul_a_vec[mul_next];
        mul_b <= mul_b_vec[mul_next];
        mul_in_valid <= 1'b1;
        mul_next++;
      end
      if (i8mul_next < i8mul_q_vec.size() && issue_now()) begin
        i8mul_q <= i8mul_q_vec[i8mul_next];
        i8mul_b <= i8mul_b_vec[i8mul_next];
        i8mul_in_valid <= 1'b1;
        i8mul_next++;
      end
      if (recip_next < recip_len_vec.size() && issue_now()) begin
        recip_len <= recip_len_vec[recip_next];
        recip_in_valid <= 1'b1;
        recip_next++;
      end
      if (sqrt_next < sqrt_a_vec.size() && issue_now()) begin
        sqrt_a <= sqrt_a_vec[sqrt_next];
        sqrt_in_valid <= 1'b1;
        sqrt_next++;
      end
      if (rcp_next < rcp_a_vec.size() && issue_now()) begin
        rcp_a <= rcp_a_vec[rcp_next];
        rcp_in_valid <= 1'b1;
        rcp_next++;
      end
    end

    if (rst_n && add_checked == add_a_vec.size() && mul_checked == mul_a_vec.size() &&
        i8mul_checked == i8mul_q_vec.size() && recip_checked == recip_len_vec.size() &&
        sqrt_checked == sqrt_a_vec.size() && rcp_checked == rcp_a_vec.size()) begin
      $display("checked %0d additions, %0d multiplications, %0d INT8 scalings, %0d reciprocals, %0d square roots,",
               add_checked, mul_checked, i8mul_checked, recip_checked, sqrt_checked);
      $display("%0d general reciprocals, %0d resets", rcp_checked, reset_count);
      $display("TEST PASSED");
      $finish;
    end
  endtask

endmodule
