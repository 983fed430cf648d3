// Bound checker of the abort stop point, bound into emp_top.
module emp_abort_stop_chk (
    clk,
    rst_n,
    abort_q_stop,
    dfetch_rd_valid,
    sched_dfetch_rd_ready,
    dfetch_rd_queue,
    idx_rd_valid,
    sched_idx_rd_ready,
    idx_rd_queue,
    idx_row_meta,
    sched_row_pop
);

`include "emp_defs.vh"

    input logic                       clk;
    input logic                       rst_n;
    input logic [NUM_QUEUES-1:0]      abort_q_stop;
    input logic                       dfetch_rd_valid;
    input logic                       sched_dfetch_rd_ready;
    input logic [QUEUE_W-1:0]         dfetch_rd_queue;
    input logic                       idx_rd_valid;
    input logic                       sched_idx_rd_ready;
    input logic [QUEUE_W-1:0]         idx_rd_queue;
    input logic [NUM_QUEUES*RM_W-1:0] idx_row_meta;
    input logic [NUM_QUEUES-1:0]      sched_row_pop;

    // The ABORT pulse is high in cycle 0 and the stop rises in cycle 1, so a
    // stop that was also up in the two cycles before marks cycle 3 or later
    logic [NUM_QUEUES-1:0] stop_d1;
    logic [NUM_QUEUES-1:0] stop_d2;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            stop_d1 <= '0;
            stop_d2 <= '0;
        end else begin
            stop_d1 <= abort_q_stop;
            stop_d2 <= stop_d1;
        end
    end

    wire [NUM_QUEUES-1:0] late = abort_q_stop & stop_d1 & stop_d2;

    // From cycle 3 of the stop on, emp_sched takes no descriptor or array
    // read of the queue and grants no row read
    a_stop_desc: assert property (@(posedge clk) disable iff (!rst_n)
        dfetch_rd_valid && sched_dfetch_rd_ready |-> !late[dfetch_rd_queue]);
    a_stop_array: assert property (@(posedge clk) disable iff (!rst_n)
        idx_rd_valid && sched_idx_rd_ready |-> !late[idx_rd_queue]);

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
        wire [KIND_W-1:0] kind = idx_row_meta[q*RM_W+RM_KIND_LSB+:KIND_W];

        a_stop_row: assert property (@(posedge clk) disable iff (!rst_n)
            sched_row_pop[q] && late[q] |-> kind != KIND_ROW && kind != KIND_GRAD && kind != KIND_UPD);
    end

endmodule

bind emp_top emp_abort_stop_chk u_abort_stop_chk (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .abort_q_stop         (abort_q_stop),
    .dfetch_rd_valid      (dfetch_rd_valid),
    .sched_dfetch_rd_ready(sched_dfetch_rd_ready),
    .dfetch_rd_queue      (dfetch_rd_queue),
    .idx_rd_valid         (idx_rd_valid),
    .sched_idx_rd_ready   (sched_idx_rd_ready),
    .idx_rd_queue         (idx_rd_queue),
    .idx_row_meta         (idx_row_meta),
    .sched_row_pop        (sched_row_pop)
);
