// Random reads and writes on one emp_ram_1r1w against a plain array
module rammap_1r1w_check #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8,
    parameter int CYCLES = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   checks
);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  logic [ WIDTH-1:0] ref_mem     [DEPTH];
  logic              ref_written [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  logic              expect_known;
  int                cycle;

  emp_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Every address is written once first, then reads and writes are random.
  // A quarter of the reads hit the address written in the same cycle, and
  // idle read cycles check that the data holds.
  always @(posedge clk) begin
    if (!rst_n) begin
      re           <= 1'b0;
      we           <= 1'b0;
      raddr        <= '0;
      waddr        <= '0;
      wdata        <= '0;
      expect_known <= 1'b0;
      cycle        <= 0;
      done         <= 1'b0;
      errors       <= 0;
      checks       <= 0;
      for (int i = 0; i < DEPTH; i++) ref_written[i] <= 1'b0;
    end else begin
      // Compare
      if (expect_known) begin
        checks <= checks + 1;
        if (rdata !== expect_data) begin
          errors <= errors + 1;
          if (errors < 5)
            $display("%m %0dx%0d cycle %0d: rdata %h, expected %h",
                     DEPTH, WIDTH, cycle, rdata, expect_data);
        end
      end

      // Reference
      if (re) begin
        expect_data  <= ref_mem[raddr];
        expect_known <= ref_written[raddr];
      end
      if (we) begin
        ref_mem[waddr]     <= wdata;
        ref_written[waddr] <= 1'b1;
      end

      // Stimulus
      cycle <= cycle + 1;
      if (cycle < DEPTH) begin
        we    <= 1'b1;
        waddr <= ADDR_W'(cycle);
        wdata <= random_word();
        re    <= $urandom_range(1) == 1;
        raddr <= random_addr();
      end else if (cycle < DEPTH + CYCLES) begin
        we    <= $urandom_range(1) == 1;
        waddr <= random_addr();
        wdata <= random_word();
        re    <= $urandom_range(2) != 0;
        raddr <= random_addr();
        if ($urandom_range(3) == 0) begin
          raddr <= waddr;
          waddr <= waddr;
        end
      end else begin
        we   <= 1'b0;
        re   <= 1'b0;
        done <= 1'b1;
      end
    end
  end

endmodule
