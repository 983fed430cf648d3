// Random reads and writes on one emp_ram_1rw against a plain array
module rammap_1rw_check #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] ref_mem     [DEPTH];
  logic              ref_written [DEPTH];
  logic [ WIDTH-1:0] expect_data;
  logic              expect_known;
  int                cycle;

  emp_ram_1rw #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  // Every address is written once first, then a random mix of reads, writes
  // and idle cycles. Writes and idle cycles between reads check the hold.
  always @(posedge clk) begin
    if (!rst_n) begin
      en           <= 1'b0;
      we           <= 1'b0;
      addr         <= '0;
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
      if (en && we) begin
        ref_mem[addr]     <= wdata;
        ref_written[addr] <= 1'b1;
      end
      if (en && !we) begin
        expect_data  <= ref_mem[addr];
        expect_known <= ref_written[addr];
      end

      // Stimulus
      cycle <= cycle + 1;
      wdata <= random_word();
      if (cycle < DEPTH) begin
        en   <= 1'b1;
        we   <= 1'b1;
        addr <= ADDR_W'(cycle);
      end else if (cycle < DEPTH + CYCLES) begin
        en   <= $urandom_range(3) != 0;
        we   <= $urandom_range(1) == 1;
        addr <= ADDR_W'($urandom_range(DEPTH - 1));
      end else begin
        en   <= 1'b0;
        we   <= 1'b0;
        done <= 1'b1;
      end
    end
  end

endmodule
