// RAM wrappers built from ASAP7 macros against a reference array, at every
// size the design uses and at the edges of the tiling rules
module tb_rammap;

  localparam int CHECKS_1R1W = 18;
  localparam int CHECKS_1RW = 6;
  localparam int CHECKS = CHECKS_1R1W + CHECKS_1RW;

  logic              clk;
  logic              rst_n;
  logic [CHECKS-1:0] done;
  int                errors [CHECKS];
  int                checks [CHECKS];
  int                cycles;
  int                total_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  // One-read, one-write sizes: those of the design, then a flop array at
  // the limit, a depth that is no power of two, an address narrower than
  // the macro's and five rows of tiles
  `define RAMMAP_1R1W(INDEX, W, D, A) \
    rammap_1r1w_check #(.WIDTH(W), .DEPTH(D), .ADDR_W(A)) u_1r1w_``INDEX ( \
        .clk(clk), .rst_n(rst_n), .done(done[INDEX]), \
        .errors(errors[INDEX]), .checks(checks[INDEX]));

  `RAMMAP_1R1W(0, 390, 64, 6)
  `RAMMAP_1R1W(1, 512, 256, 8)
  `RAMMAP_1R1W(2, 512, 512, 9)
  `RAMMAP_1R1W(3, 212, 512, 9)
  `RAMMAP_1R1W(4, 1024, 128, 7)
  `RAMMAP_1R1W(5, 256, 32, 5)
  `RAMMAP_1R1W(6, 512, 64, 6)
  `RAMMAP_1R1W(7, 516, 32, 5)
  `RAMMAP_1R1W(8, 47, 128, 7)
  `RAMMAP_1R1W(9, 137, 64, 6)
  `RAMMAP_1R1W(10, 96, 64, 6)
  `RAMMAP_1R1W(11, 184, 64, 6)
  `RAMMAP_1R1W(12, 512, 32, 5)
  `RAMMAP_1R1W(13, 64, 64, 6)
  `RAMMAP_1R1W(14, 100, 48, 6)
  `RAMMAP_1R1W(15, 512, 16, 4)
  `RAMMAP_1R1W(16, 40, 640, 10)
  `RAMMAP_1R1W(17, 200, 200, 8)

  // One-port sizes: flops, then each macro and three rows of tiles
  `define RAMMAP_1RW(INDEX, W, D, A) \
    rammap_1rw_check #(.WIDTH(W), .DEPTH(D), .ADDR_W(A)) u_1rw_``INDEX ( \
        .clk(clk), .rst_n(rst_n), .done(done[INDEX]), \
        .errors(errors[INDEX]), .checks(checks[INDEX]));

  `RAMMAP_1RW(18, 64, 64, 6)
  `RAMMAP_1RW(19, 200, 32, 5)
  `RAMMAP_1RW(20, 300, 64, 6)
  `RAMMAP_1RW(21, 64, 512, 9)
  `RAMMAP_1RW(22, 100, 600, 10)
  `RAMMAP_1RW(23, 512, 16, 4)

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 20000) $fatal(1, "watchdog: done %b", done);
  end

  initial begin
    cycles = 0;
    wait (rst_n && &done);
    @(posedge clk);
    total_errors = 0;
    for (int i = 0; i < CHECKS; i++) begin
      total_errors += errors[i];
      if (checks[i] < 100) $fatal(1, "check %0d compared only %0d words", i, checks[i]);
    end
    if (total_errors != 0) $fatal(1, "%0d mismatches", total_errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
