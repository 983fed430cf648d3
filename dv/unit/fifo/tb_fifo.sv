// Shared FIFO against a queue model, with random pressure on both sides and
// a reset in the middle of traffic, and the reset synchronizer on the same clock.
module tb_fifo;

  localparam int WIDTH = 16;
  localparam int DEPTH = 5;
  localparam int CNT_W = 3;
  localparam int ITEMS = 4000;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  int               accepted;
  int               checked;
  int               cycles;

  logic             sync_in_n;
  logic             sync_out_n;
  logic             sync_ready_n;
  int               sync_rounds;

  emp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  emp_rst_sync sync_dut (
      .clk      (clk),
      .rst_in_n   (sync_in_n),
      .rst_out_n  (sync_out_n),
      .rst_ready_n(sync_ready_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 50000) $fatal(1, "watchdog: %0d items checked", checked);
  end

  // Scoreboard
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (model.size() == 0) $fatal(1, "pop from an empty FIFO");
        if (out_data !== model[0]) $fatal(1, "data %h, expected %h", out_data, model[0]);
        void'(model.pop_front());
        checked++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        accepted++;
      end
    end
  end

  // Stimulus
  always @(negedge clk) begin
    in_valid  <= ($urandom_range(0, 3) != 0);
    in_data   <= WIDTH'($urandom);
    out_ready <= ($urandom_range(0, 2) != 0);
  end

  // Reset synchronizer
  initial begin
    sync_rounds = 0;
    sync_in_n   = 1'b0;
    repeat (2) @(posedge clk);
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      if (sync_out_n !== 1'b0) $fatal(1, "synchronized reset released while its input is low");
      if (sync_ready_n !== sync_out_n) $fatal(1, "PREADY reset copy differs: %b against %b", sync_ready_n, sync_out_n);
      sync_in_n = 1'b1;
      @(posedge clk);
      #1;
      if (sync_out_n !== 1'b0) $fatal(1, "synchronized reset released on the first edge");
      if (sync_ready_n !== sync_out_n) $fatal(1, "PREADY reset copy differs: %b against %b", sync_ready_n, sync_out_n);
      @(posedge clk);
      #1;
      if (sync_out_n !== 1'b1) $fatal(1, "synchronized reset still low after the second edge");
      if (sync_ready_n !== sync_out_n) $fatal(1, "PREADY reset copy differs: %b against %b", sync_ready_n, sync_out_n);
      repeat ($urandom_range(0, 4)) @(posedge clk);

      // Assert between two edges: the output must follow with no clock
      #2;
      sync_in_n = 1'b0;
      #1;
      if (sync_out_n !== 1'b0) $fatal(1, "synchronized reset did not assert asynchronously");
      if (sync_ready_n !== sync_out_n) $fatal(1, "PREADY reset copy differs: %b against %b", sync_ready_n, sync_out_n);
      repeat ($urandom_range(0, 3)) @(posedge clk);
      sync_rounds++;
    end
  end

  initial begin
    cycles = 0;
    accepted = 0;
    checked = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    wait (accepted > ITEMS / 2);
    @(negedge clk);
    rst_n = 1'b0;
    model.delete();
    @(negedge clk);
    if (out_valid !== 1'b0 || count !== '0) $fatal(1, "FIFO not empty in reset");
    rst_n = 1'b1;

    wait (accepted > ITEMS);
    if (sync_rounds != 8) $fatal(1, "reset synchronizer checked %0d times of 8", sync_rounds);
    $display("checked %0d items", checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
