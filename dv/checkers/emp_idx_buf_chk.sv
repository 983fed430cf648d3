// Bound checker for the emp_idx_buf FIFOs.
module emp_idx_buf_chk #(
    parameter int WIDTH    = 8,
    parameter int DEPTH    = 2,
    parameter int CNT_W    = 2,
    parameter int PUSH_MAX = 1,
    parameter int PUSH_W   = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [PUSH_W-1:0]         push_count,
    input logic [PUSH_MAX*WIDTH-1:0] push_data,
    input logic                      pop,
    input logic                      head_valid,
    input logic [WIDTH-1:0]          head_data,
    input logic [CNT_W-1:0]          count
);

  // Entries in push order
  logic [WIDTH-1:0] expected[$];

  wire pop_ok = pop && head_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop_ok && expected.size() != 0) void'(expected.pop_front());
      for (int j = 0; j < PUSH_MAX; j++) begin
        if (j < int'(push_count)) expected.push_back(push_data[j*WIDTH+:WIDTH]);
      end
    end
  end

  wire [CNT_W:0]   expected_count = (CNT_W + 1)'(expected.size());
  wire [WIDTH-1:0] expected_head = (expected.size() != 0) ? expected[0] : '0;

  // Room is used only as the formal proof assumes
  a_push_lanes: assert property (@(posedge clk) disable iff (!rst_n) push_count <= PUSH_MAX);
  a_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
                                  int'(count) + int'(push_count) - int'(pop_ok) <= DEPTH);

  // Count, order, no loss and no duplication
  a_count: assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} == expected_count);
  a_head_valid: assert property (@(posedge clk) disable iff (!rst_n) head_valid == (expected_count != 0));
  a_head_data: assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_data == expected_head);

endmodule

bind emp_idx_buf emp_idx_buf_chk #(
    .WIDTH   (WIDTH),
    .DEPTH   (DEPTH),
    .CNT_W   (CNT_W),
    .PUSH_MAX(PUSH_MAX),
    .PUSH_W  (PUSH_W)
) u_idx_buf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_count(push_count),
    .push_data (push_data),
    .pop       (pop),
    .head_valid(head_valid),
    .head_data (head_data),
    .count     (count)
);
