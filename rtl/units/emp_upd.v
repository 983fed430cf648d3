// Update unit. Placeholder with the final ports until the datapath is built.
module emp_upd (
    clk,
    rst_n,
    dfetch_job_valid,
    idx_job_ready,
    dfetch_job_jslot,
    dfetch_job_lr,
    dfetch_job_eps,
    deq_uchunk_valid,
    upd_chunk_ready,
    deq_chunk_data,
    deq_chunk_meta,
    deq_chunk_index,
    deq_chunk_last,
    deq_chunk_state,
    upd_out_valid,
    wr_upd_ready,
    upd_out_data,
    upd_out_meta,
    upd_out_index,
    upd_out_last,
    upd_out_state
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Job broadcast
    input wire dfetch_job_valid;
    input wire idx_job_ready;
    input wire [JSLOT_W-1:0] dfetch_job_jslot;
    input wire [FP_W-1:0] dfetch_job_lr;
    input wire [FP_W-1:0] dfetch_job_eps;

    // Chunks from emp_deq
    input wire deq_uchunk_valid;
    output wire upd_chunk_ready;
    input wire [CHUNK_W-1:0] deq_chunk_data;
    input wire [RM_W-1:0] deq_chunk_meta;
    input wire [CHUNK_ID_W-1:0] deq_chunk_index;
    input wire deq_chunk_last;
    input wire [FP_W-1:0] deq_chunk_state;

    // Updated rows to emp_wr
    output wire upd_out_valid;
    input wire wr_upd_ready;
    output wire [LINE_BITS-1:0] upd_out_data;
    output wire [RM_W-1:0] upd_out_meta;
    output wire [UPD_GROUP_W-1:0] upd_out_index;
    output wire upd_out_last;
    output wire [FP_W-1:0] upd_out_state;

    assign upd_chunk_ready = 1'b1;
    assign upd_out_valid = 1'b0;
    assign upd_out_data = {LINE_BITS{1'b0}};
    assign upd_out_meta = {RM_W{1'b0}};
    assign upd_out_index = {UPD_GROUP_W{1'b0}};
    assign upd_out_last = 1'b0;
    assign upd_out_state = {FP_W{1'b0}};

endmodule
