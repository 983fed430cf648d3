// Bound checker for the row buffers of emp_idx_out.
module emp_idx_out_chk #(
    parameter int NUM_QUEUES  = 16,
    parameter int QUEUE_W     = 4,
    parameter int RM_W        = 8,
    parameter int ADDR_W      = 48,
    parameter int ROW_LINES_W = 6,
    parameter int KIND_LSB    = 0,
    parameter int KIND_W      = 3,
    parameter int KIND_ROW    = 0,
    parameter int KIND_GRAD   = 5,
    parameter int KIND_UPD    = 6,
    parameter int DETAIL_LSB  = 0,
    parameter int DEPTH       = 4,
    parameter int CNT_W       = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s1_valid,
    input logic [QUEUE_W-1:0]                s1_queue,
    input logic                              s2_valid,
    input logic [QUEUE_W-1:0]                s2_queue,
    input logic [RM_W+ROW_LINES_W-1:0]       push_data,
    input logic [NUM_QUEUES-1:0]             sched_row_pop,
    input logic [NUM_QUEUES-1:0]             idx_row_valid,
    input logic [NUM_QUEUES*RM_W-1:0]        idx_row_meta,
    input logic [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr,
    input logic [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split,
    input logic [NUM_QUEUES*CNT_W-1:0]       count_all
);

  localparam int ENTRY_W = RM_W + ROW_LINES_W;

  // Each buffer as seen at the ports behaves as an emp_idx_buf: count, order,
  // no loss and no duplication
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic              push;
    logic              in_s1;
    logic [CNT_W-1:0]  shown;
    logic [RM_W-1:0]   meta;
    logic [ADDR_W-1:0] addr;

    assign push  = s2_valid && s2_queue == QUEUE_W'(q);
    assign in_s1 = s1_valid && s1_queue == QUEUE_W'(q);
    assign shown = count_all[q*CNT_W+:CNT_W];
    assign meta  = idx_row_meta[q*RM_W+:RM_W];
    assign addr  = idx_row_addr[q*ADDR_W+:ADDR_W];

    emp_idx_buf_chk #(
        .WIDTH   (ENTRY_W),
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
        .head_data ({meta, idx_row_split[q*ROW_LINES_W+:ROW_LINES_W]}),
        .count     (shown)
    );

    // A pop is applied a cycle late, so the push must fit without it
    a_room: assert property (@(posedge clk) disable iff (!rst_n) int'(shown) + int'(push) <= DEPTH);

    // Room counts the items in both address stages
    a_held: assert property (@(posedge clk) disable iff (!rst_n)
                             int'(shown) + int'(in_s1) + int'(push) <= DEPTH);

    logic read;

    assign read = meta[KIND_LSB+:KIND_W] inside {KIND_W'(KIND_ROW), KIND_W'(KIND_GRAD), KIND_W'(KIND_UPD)};

    a_head_addr: assert property (@(posedge clk) disable iff (!rst_n)
                                  idx_row_valid[q] |-> addr == (read ? meta[DETAIL_LSB+:ADDR_W] : '0));

    // Internal state of the buffer, as the k-induction uses it. The entries
    // behind the head must match the entries expected, in order.
    logic [CNT_W-1:0]         used;
    logic                     pop_late;
    logic [DEPTH*ENTRY_W-1:0] entries;

    assign used     = emp_idx_out.g_rowq[q].used;
    assign pop_late = emp_idx_out.g_rowq[q].pop_late;
    assign entries  = emp_idx_out.g_rowq[q].entries;

    a_late_pop: assert property (@(posedge clk) disable iff (!rst_n)
                                 used == shown + CNT_W'(pop_late) && int'(used) <= DEPTH);

    for (genvar k = 0; k < DEPTH; k++) begin : g_entry
      a_stored: assert property (@(posedge clk) disable iff (!rst_n)
                                 k < int'(shown) |->
                                 entries[(k+int'(pop_late))*ENTRY_W+:ENTRY_W] == u_buf_chk.expected[k]);
    end
  end

endmodule

bind emp_idx_out emp_idx_out_chk #(
    .NUM_QUEUES (NUM_QUEUES),
    .QUEUE_W    (QUEUE_W),
    .RM_W       (RM_W),
    .ADDR_W     (ADDR_W),
    .ROW_LINES_W(ROW_LINES_W),
    .KIND_LSB   (RM_KIND_LSB),
    .KIND_W     (KIND_W),
    .KIND_ROW   (KIND_ROW),
    .KIND_GRAD  (KIND_GRAD),
    .KIND_UPD   (KIND_UPD),
    .DETAIL_LSB (RM_DETAIL_LSB),
    .DEPTH      (ROWQ_DEPTH),
    .CNT_W      (ROWQ_CNT_W)
) u_idx_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s1_valid     (s1_valid),
    .s1_queue     (s1_queue),
    .s2_valid     (s2_valid),
    .s2_queue     (s2_queue),
    .push_data    (push_data),
    .sched_row_pop(sched_row_pop),
    .idx_row_valid(idx_row_valid),
    .idx_row_meta (idx_row_meta),
    .idx_row_addr (idx_row_addr),
    .idx_row_split(idx_row_split),
    .count_all    (count_all)
);
