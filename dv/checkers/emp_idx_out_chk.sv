// Bound checker for the row buffers of emp_idx_out.
module emp_idx_out_chk #(
    parameter int NUM_QUEUES  = 16,
    parameter int QUEUE_W     = 4,
    parameter int RM_W        = 8,
    parameter int ROW_LINES_W = 6,
    parameter int DEPTH       = 4,
    parameter int CNT_W       = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s2_valid,
    input logic [QUEUE_W-1:0]                s2_queue,
    input logic [RM_W+ROW_LINES_W-1:0]       push_data,
    input logic [NUM_QUEUES-1:0]             sched_row_pop,
    input logic [NUM_QUEUES-1:0]             idx_row_valid,
    input logic [NUM_QUEUES*RM_W-1:0]        idx_row_meta,
    input logic [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split,
    input logic [NUM_QUEUES*CNT_W-1:0]       count_all
);

  // Each buffer as seen at the ports behaves as an emp_idx_buf: count, order,
  // no loss and no duplication
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic             push;
    logic [CNT_W-1:0] shown;

    assign push  = s2_valid && s2_queue == QUEUE_W'(q);
    assign shown = count_all[q*CNT_W+:CNT_W];

    emp_idx_buf_chk #(
        .WIDTH   (RM_W + ROW_LINES_W),
        .DEPTH   (DEPTH),
        .CNT_W   (CNT_W),
        .PUSH_MAX(1),
        .PUSH_W  (1)
    ) u_buf_chk (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_count(push),
        .push_data (push_data),
        .pop       (sched_row_pop[q]),
        .head_valid(idx_row_valid[q]),
        .head_data ({idx_row_meta[q*RM_W+:RM_W], idx_row_split[q*ROW_LINES_W+:ROW_LINES_W]}),
        .count     (shown)
    );

    // A pop is applied a cycle late, so the push must fit without it
    a_room: assert property (@(posedge clk) disable iff (!rst_n) int'(shown) + int'(push) <= DEPTH);
  end

endmodule

bind emp_idx_out emp_idx_out_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .QUEUE_W    (QUEUE_W),
    .RM_W       (RM_W),
    .ROW_LINES_W(ROW_LINES_W),
    .DEPTH      (ROWQ_DEPTH),
    .CNT_W      (ROWQ_CNT_W)
) u_idx_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s2_valid     (s2_valid),
    .s2_queue     (s2_queue),
    .push_data    (push_data),
    .sched_row_pop(sched_row_pop),
    .idx_row_valid(idx_row_valid),
    .idx_row_meta (idx_row_meta),
    .idx_row_split(idx_row_split),
    .count_all    (count_all)
);
