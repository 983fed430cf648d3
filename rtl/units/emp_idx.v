// Index streams. Jobs wait in a RAM, per queue in arrival order, until the
// queue's walker is free. The walker reads the job's offsets, indices and
// weights ahead into the queue's 16 staging lines, splits bags, checks bounds
// and emits the queue's row stream, which leaves through per-queue buffers.
module emp_idx (
    clk,
    rst_n,
    dfetch_job_valid,
    idx_job_ready,
    dfetch_job_jslot,
    dfetch_job_domain,
    dfetch_job_code,
    dfetch_job_detail,
    dfetch_job_row_base,
    dfetch_job_rows,
    dfetch_job_stride,
    dfetch_job_dim,
    dfetch_job_fmt,
    dfetch_job_mode,
    dfetch_job_idx64,
    dfetch_job_off64,
    dfetch_job_oob_fault,
    dfetch_job_num_bags,
    dfetch_job_num_indices,
    dfetch_job_index_addr,
    dfetch_job_offset_addr,
    dfetch_job_weight_addr,
    abort_q_stop,
    rob_stop_valid,
    rob_stop_jslot,
    idx_rd_valid,
    sched_idx_rd_ready,
    idx_rd_queue,
    idx_rd_domain,
    idx_rd_addr,
    idx_rd_beats,
    idx_rd_sline,
    rdq_r_data,
    rdq_r_err,
    rdq_stage_valid,
    rdq_stage_line,
    idx_row_valid,
    idx_row_meta,
    idx_row_addr,
    idx_row_split,
    sched_row_pop
);

`include "emp_defs.vh"

    localparam STREAMS = 3;
    localparam NUM_STREAMS = NUM_QUEUES * STREAMS;
    localparam STREAM_W = 2;
    localparam OFS_W = COUNT_W + 1;
    localparam LADDR_W = ADDR_W - LINE_OFS_W;
    localparam LINES_W = 23;
    localparam USE_W = 5;
    localparam ENTRY_W = 4;
    localparam VALUE_W = 64;
    localparam JOB_CNT_W = 3;

    // Job record in the job RAM
    localparam JOB_JSLOT_LSB = 0;
    localparam JOB_DOMAIN_LSB = JOB_JSLOT_LSB + JSLOT_W;
    localparam JOB_CODE_LSB = JOB_DOMAIN_LSB + DOMAIN_W;
    localparam JOB_DETAIL_LSB = JOB_CODE_LSB + CODE_W;
    localparam JOB_BASE_LSB = JOB_DETAIL_LSB + DETAIL_W;
    localparam JOB_ROWS_LSB = JOB_BASE_LSB + ADDR_W;
    localparam JOB_STRIDE_LSB = JOB_ROWS_LSB + ROWS_W;
    localparam JOB_DIM_LSB = JOB_STRIDE_LSB + STRIDE_W;
    localparam JOB_FMT_LSB = JOB_DIM_LSB + DIM_W;
    localparam JOB_MODE_LSB = JOB_FMT_LSB + FMT_W;
    localparam JOB_IDX64_BIT = JOB_MODE_LSB + MODE_W;
    localparam JOB_OFF64_BIT = JOB_IDX64_BIT + 1;
    localparam JOB_OOB_BIT = JOB_OFF64_BIT + 1;
    localparam JOB_BAGS_LSB = JOB_OOB_BIT + 1;
    localparam JOB_NIDX_LSB = JOB_BAGS_LSB + COUNT_W;
    localparam JOB_IADDR_LSB = JOB_NIDX_LSB + COUNT_W;
    localparam JOB_OADDR_LSB = JOB_IADDR_LSB + ADDR_W;
    localparam JOB_WADDR_LSB = JOB_OADDR_LSB + ADDR_W;
    localparam JOB_W = JOB_WADDR_LSB + ADDR_W;

    input  wire                              clk;
    input  wire                              rst_n;
    input  wire                              dfetch_job_valid;
    output wire                              idx_job_ready;
    input  wire [JSLOT_W-1:0]                dfetch_job_jslot;
    input  wire [DOMAIN_W-1:0]               dfetch_job_domain;
    input  wire [CODE_W-1:0]                 dfetch_job_code;
    input  wire [DETAIL_W-1:0]               dfetch_job_detail;
    input  wire [ADDR_W-1:0]                 dfetch_job_row_base;
    input  wire [ROWS_W-1:0]                 dfetch_job_rows;
    input  wire [STRIDE_W-1:0]               dfetch_job_stride;
    input  wire [DIM_W-1:0]                  dfetch_job_dim;
    input  wire [FMT_W-1:0]                  dfetch_job_fmt;
    input  wire [MODE_W-1:0]                 dfetch_job_mode;
    input  wire                              dfetch_job_idx64;
    input  wire                              dfetch_job_off64;
    input  wire                              dfetch_job_oob_fault;
    input  wire [COUNT_W-1:0]                dfetch_job_num_bags;
    input  wire [COUNT_W-1:0]                dfetch_job_num_indices;
    input  wire [ADDR_W-1:0]                 dfetch_job_index_addr;
    input  wire [ADDR_W-1:0]                 dfetch_job_offset_addr;
    input  wire [ADDR_W-1:0]                 dfetch_job_weight_addr;
    input  wire [NUM_QUEUES-1:0]             abort_q_stop;
    input  wire                              rob_stop_valid;
    input  wire [JSLOT_W-1:0]                rob_stop_jslot;
    output wire                              idx_rd_valid;
    input  wire                              sched_idx_rd_ready;
    output wire [QUEUE_W-1:0]                idx_rd_queue;
    output wire [DOMAIN_W-1:0]               idx_rd_domain;
    output wire [ADDR_W-1:0]                 idx_rd_addr;
    output wire [CTL_BEATS_W-1:0]            idx_rd_beats;
    output wire [STAGE_ID_W-1:0]             idx_rd_sline;
    input  wire [LINE_BITS-1:0]              rdq_r_data;
    input  wire                              rdq_r_err;
    input  wire                              rdq_stage_valid;
    input  wire [STAGE_ID_W-1:0]             rdq_stage_line;
    output wire [NUM_QUEUES-1:0]             idx_row_valid;
    output wire [NUM_QUEUES*RM_W-1:0]        idx_row_meta;
    output wire [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr;
    output wire [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    input  wire [NUM_QUEUES-1:0]             sched_row_pop;

    // Walker outputs, flat per queue
    wire [NUM_QUEUES-1:0]             walk_idle;
    wire [NUM_QUEUES-1:0]             walk_run;
    wire [NUM_QUEUES-1:0]             walk_done;
    wire [NUM_QUEUES*STREAMS-1:0]     setup_req;
    wire [NUM_QUEUES*STREAMS-1:0]     setup_ack;
    wire [NUM_QUEUES*OFS_W-1:0]       start_elem;
    wire [NUM_QUEUES*DOMAIN_W-1:0]    job_domain;
    wire [NUM_QUEUES*ROWS_W-1:0]      job_rows;
    wire [NUM_QUEUES*STRIDE_W-1:0]    job_stride;
    wire [NUM_QUEUES*ADDR_W-1:0]      job_row_base;
    wire [NUM_QUEUES-1:0]             job_wsum;
    wire [NUM_QUEUES-1:0]             job_idx64;
    wire [NUM_QUEUES-1:0]             job_off64;
    wire [NUM_QUEUES*COUNT_W-1:0]     job_num_bags;
    wire [NUM_QUEUES*COUNT_W-1:0]     job_num_indices;
    wire [NUM_QUEUES*ADDR_W-1:0]      job_index_addr;
    wire [NUM_QUEUES*ADDR_W-1:0]      job_offset_addr;
    wire [NUM_QUEUES*ADDR_W-1:0]      job_weight_addr;
    wire [NUM_QUEUES-1:0]             item_valid;
    wire [NUM_QUEUES-1:0]             item_grant;
    wire [NUM_QUEUES*RM_W-1:0]        item_meta;

    // Entry buffer heads
    wire [NUM_QUEUES-1:0]             off_valid;
    wire [NUM_QUEUES-1:0]             off_err;
    wire [NUM_QUEUES*ADDR_W-1:0]      off_data;
    wire [NUM_QUEUES-1:0]             off_pop;
    wire [NUM_QUEUES-1:0]             ix_valid;
    wire [NUM_QUEUES-1:0]             ix_err;
    wire [NUM_QUEUES-1:0]             ix_oob;
    wire [NUM_QUEUES*VALUE_W-1:0]     ix_data;
    wire [NUM_QUEUES-1:0]             ix_pop;
    wire [NUM_QUEUES-1:0]             wt_valid;
    wire [NUM_QUEUES-1:0]             wt_err;
    wire [NUM_QUEUES*ADDR_W-1:0]      wt_data;
    wire [NUM_QUEUES-1:0]             wt_pop;

    // Stream bookkeeping between units
    wire                              setup_valid;
    wire [QUEUE_W-1:0]                setup_queue;
    wire [STREAM_W-1:0]               setup_stream;
    wire [LADDR_W-1:0]                setup_line;
    wire [LINES_W-1:0]                setup_lines;
    wire [ENTRY_W-1:0]                setup_entry;
    wire [NUM_QUEUES-1:0]             setup_busy;
    wire                              free_valid;
    wire [QUEUE_W-1:0]                free_queue;
    wire [STREAM_W-1:0]               free_stream;
    wire [NUM_STREAMS*LADDR_W-1:0]    next_line_all;
    wire [NUM_STREAMS*USE_W-1:0]      in_use_all;
    wire [NUM_QUEUES-1:0]             reads_idle;
    wire [NUM_QUEUES-1:0]             fill_busy;

    // Registered stop inputs
    reg  [NUM_QUEUES-1:0]             abort_s1;
    reg                               rob_stop_valid_s1;
    reg  [JSLOT_W-1:0]                rob_stop_jslot_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            abort_s1 <= {NUM_QUEUES{1'b0}};
            rob_stop_valid_s1 <= 1'b0;
            rob_stop_jslot_s1 <= {JSLOT_W{1'b0}};
        end else begin
            abort_s1 <= abort_q_stop;
            rob_stop_valid_s1 <= rob_stop_valid;
            rob_stop_jslot_s1 <= rob_stop_jslot;
        end
    end

    // Job intake
    reg                  accept_en;
    reg  [JOB_CNT_W-1:0] job_count[0:NUM_QUEUES-1];
    reg  [JOB_CNT_W-1:0] job_wait[0:NUM_QUEUES-1];
    reg  [JSEQ_W-1:0]    wr_seq[0:NUM_QUEUES-1];
    reg  [JSEQ_W-1:0]    rd_seq[0:NUM_QUEUES-1];

    wire [QUEUE_W-1:0]   in_queue = dfetch_job_jslot[JSLOT_W-1-:QUEUE_W];
    wire                 job_take = dfetch_job_valid && idx_job_ready;

    assign idx_job_ready = accept_en && (job_count[in_queue] != JOBS_PER_QUEUE[JOB_CNT_W-1:0]);

    wire [JOB_W-1:0] job_in;
    assign job_in[JOB_JSLOT_LSB+:JSLOT_W] = dfetch_job_jslot;
    assign job_in[JOB_DOMAIN_LSB+:DOMAIN_W] = dfetch_job_domain;
    assign job_in[JOB_CODE_LSB+:CODE_W] = dfetch_job_code;
    assign job_in[JOB_DETAIL_LSB+:DETAIL_W] = dfetch_job_detail;
    assign job_in[JOB_BASE_LSB+:ADDR_W] = dfetch_job_row_base;
    assign job_in[JOB_ROWS_LSB+:ROWS_W] = dfetch_job_rows;
    assign job_in[JOB_STRIDE_LSB+:STRIDE_W] = dfetch_job_stride;
    assign job_in[JOB_DIM_LSB+:DIM_W] = dfetch_job_dim;
    assign job_in[JOB_FMT_LSB+:FMT_W] = dfetch_job_fmt;
    assign job_in[JOB_MODE_LSB+:MODE_W] = dfetch_job_mode;
    assign job_in[JOB_IDX64_BIT] = dfetch_job_idx64;
    assign job_in[JOB_OFF64_BIT] = dfetch_job_off64;
    assign job_in[JOB_OOB_BIT] = dfetch_job_oob_fault;
    assign job_in[JOB_BAGS_LSB+:COUNT_W] = dfetch_job_num_bags;
    assign job_in[JOB_NIDX_LSB+:COUNT_W] = dfetch_job_num_indices;
    assign job_in[JOB_IADDR_LSB+:ADDR_W] = dfetch_job_index_addr;
    assign job_in[JOB_OADDR_LSB+:ADDR_W] = dfetch_job_offset_addr;
    assign job_in[JOB_WADDR_LSB+:ADDR_W] = dfetch_job_weight_addr;

    // Job loader: one queue per cycle, read the next job into the walker
    wire [NUM_QUEUES-1:0] load_req;
    wire [NUM_QUEUES-1:0] load_grant;
    wire                  load_any;
    reg                   load_s1;
    reg  [QUEUE_W-1:0]    load_queue_s1;
    wire [JOB_W-1:0]      job_out;

    genvar g;
    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_load
            assign load_req[g] = (job_wait[g] != {JOB_CNT_W{1'b0}}) && walk_idle[g] &&
                                 !(load_s1 && (load_queue_s1 == g));
        end
    endgenerate

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_load_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (load_req),
        .advance(load_any),
        .grant  (load_grant),
        .any    (load_any)
    );

    reg [QUEUE_W-1:0] load_queue;
    integer q;
    always @(*) begin
        load_queue = {QUEUE_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            if (load_grant[q]) begin
                load_queue = q[QUEUE_W-1:0];
            end
        end
    end

    emp_ram_1r1w #(
        .WIDTH (JOB_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_jobs (
        .clk  (clk),
        .re   (load_any),
        .raddr({load_queue, rd_seq[load_queue]}),
        .rdata(job_out),
        .we   (job_take),
        .waddr({in_queue, wr_seq[in_queue]}),
        .wdata(job_in)
    );

    // Job counts: started jobs per queue, and those not yet in the walker
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            accept_en <= 1'b0;
            load_s1 <= 1'b0;
            load_queue_s1 <= {QUEUE_W{1'b0}};
            for (q = 0; q < NUM_QUEUES; q = q + 1) begin
                job_count[q] <= {JOB_CNT_W{1'b0}};
                job_wait[q] <= {JOB_CNT_W{1'b0}};
                wr_seq[q] <= {JSEQ_W{1'b0}};
                rd_seq[q] <= {JSEQ_W{1'b0}};
            end
        end else begin
            accept_en <= 1'b1;
            load_s1 <= load_any;
            load_queue_s1 <= load_queue;
            for (q = 0; q < NUM_QUEUES; q = q + 1) begin
                job_count[q] <= job_count[q] +
                                {{(JOB_CNT_W - 1) {1'b0}}, job_take && (in_queue == q[QUEUE_W-1:0])} -
                                {{(JOB_CNT_W - 1) {1'b0}}, walk_done[q]};
                job_wait[q] <= job_wait[q] +
                               {{(JOB_CNT_W - 1) {1'b0}}, job_take && (in_queue == q[QUEUE_W-1:0])} -
                               {{(JOB_CNT_W - 1) {1'b0}}, load_grant[q]};
                if (job_take && (in_queue == q[QUEUE_W-1:0])) begin
                    wr_seq[q] <= wr_seq[q] + 1'b1;
                end
                if (load_grant[q]) begin
                    rd_seq[q] <= rd_seq[q] + 1'b1;
                end
            end
        end
    end

    // Walkers
    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_walk
            emp_idx_walk u_walk (
                .clk             (clk),
                .rst_n           (rst_n),
                .load_valid      (load_s1 && (load_queue_s1 == g)),
                .load_jslot      (job_out[JOB_JSLOT_LSB+:JSLOT_W]),
                .load_domain     (job_out[JOB_DOMAIN_LSB+:DOMAIN_W]),
                .load_code       (job_out[JOB_CODE_LSB+:CODE_W]),
                .load_detail     (job_out[JOB_DETAIL_LSB+:DETAIL_W]),
                .load_row_base   (job_out[JOB_BASE_LSB+:ADDR_W]),
                .load_rows       (job_out[JOB_ROWS_LSB+:ROWS_W]),
                .load_stride     (job_out[JOB_STRIDE_LSB+:STRIDE_W]),
                .load_dim        (job_out[JOB_DIM_LSB+:DIM_W]),
                .load_fmt        (job_out[JOB_FMT_LSB+:FMT_W]),
                .load_mode       (job_out[JOB_MODE_LSB+:MODE_W]),
                .load_idx64      (job_out[JOB_IDX64_BIT]),
                .load_off64      (job_out[JOB_OFF64_BIT]),
                .load_oob_fault  (job_out[JOB_OOB_BIT]),
                .load_num_bags   (job_out[JOB_BAGS_LSB+:COUNT_W]),
                .load_num_indices(job_out[JOB_NIDX_LSB+:COUNT_W]),
                .load_index_addr (job_out[JOB_IADDR_LSB+:ADDR_W]),
                .load_offset_addr(job_out[JOB_OADDR_LSB+:ADDR_W]),
                .load_weight_addr(job_out[JOB_WADDR_LSB+:ADDR_W]),
                .abort_stop      (abort_s1[g]),
                .rob_stop_valid  (rob_stop_valid_s1),
                .rob_stop_jslot  (rob_stop_jslot_s1),
                .off_valid       (off_valid[g]),
                .off_err         (off_err[g]),
                .off_data        (off_data[g*ADDR_W+:ADDR_W]),
                .off_pop         (off_pop[g]),
                .ix_valid        (ix_valid[g]),
                .ix_err          (ix_err[g]),
                .ix_oob          (ix_oob[g]),
                .ix_data         (ix_data[g*VALUE_W+:VALUE_W]),
                .ix_pop          (ix_pop[g]),
                .wt_valid        (wt_valid[g]),
                .wt_err          (wt_err[g]),
                .wt_data         (wt_data[g*ADDR_W+:ADDR_W]),
                .wt_pop          (wt_pop[g]),
                .drained         (reads_idle[g] && !fill_busy[g] && !setup_busy[g]),
                .idle            (walk_idle[g]),
                .run             (walk_run[g]),
                .setup_req       (setup_req[g*STREAMS+:STREAMS]),
                .setup_ack       (setup_ack[g*STREAMS+:STREAMS]),
                .start_elem      (start_elem[g*OFS_W+:OFS_W]),
                .job_domain      (job_domain[g*DOMAIN_W+:DOMAIN_W]),
                .job_rows        (job_rows[g*ROWS_W+:ROWS_W]),
                .job_stride      (job_stride[g*STRIDE_W+:STRIDE_W]),
                .job_row_base    (job_row_base[g*ADDR_W+:ADDR_W]),
                .job_wsum        (job_wsum[g]),
                .job_idx64       (job_idx64[g]),
                .job_off64       (job_off64[g]),
                .job_num_bags    (job_num_bags[g*COUNT_W+:COUNT_W]),
                .job_num_indices (job_num_indices[g*COUNT_W+:COUNT_W]),
                .job_index_addr  (job_index_addr[g*ADDR_W+:ADDR_W]),
                .job_offset_addr (job_offset_addr[g*ADDR_W+:ADDR_W]),
                .job_weight_addr (job_weight_addr[g*ADDR_W+:ADDR_W]),
                .item_valid      (item_valid[g]),
                .item_grant      (item_grant[g]),
                .item_meta       (item_meta[g*RM_W+:RM_W]),
                .job_done        (walk_done[g])
            );
        end
    endgenerate

    // Stream setup
    emp_idx_setup u_setup (
        .clk        (clk),
        .rst_n      (rst_n),
        .setup_req  (setup_req),
        .setup_ack  (setup_ack),
        .run        (walk_run),
        .idx64      (job_idx64),
        .off64      (job_off64),
        .start_elem (start_elem),
        .num_bags   (job_num_bags),
        .num_indices(job_num_indices),
        .index_addr (job_index_addr),
        .offset_addr(job_offset_addr),
        .weight_addr(job_weight_addr),
        .wr_valid   (setup_valid),
        .wr_queue   (setup_queue),
        .wr_stream  (setup_stream),
        .wr_line    (setup_line),
        .wr_lines   (setup_lines),
        .wr_entry   (setup_entry),
        .busy       (setup_busy)
    );

    // Array reads
    emp_idx_fetch u_fetch (
        .clk               (clk),
        .rst_n             (rst_n),
        .run               (walk_run),
        .wsum              (job_wsum),
        .job_domain        (job_domain),
        .setup_valid       (setup_valid),
        .setup_queue       (setup_queue),
        .setup_stream      (setup_stream),
        .setup_line        (setup_line),
        .setup_lines       (setup_lines),
        .flush             (walk_done),
        .free_valid        (free_valid),
        .free_queue        (free_queue),
        .free_stream       (free_stream),
        .land_valid        (rdq_stage_valid),
        .land_queue        (rdq_stage_line[STAGE_ID_W-1-:QUEUE_W]),
        .idx_rd_valid      (idx_rd_valid),
        .sched_idx_rd_ready(sched_idx_rd_ready),
        .idx_rd_queue      (idx_rd_queue),
        .idx_rd_domain     (idx_rd_domain),
        .idx_rd_addr       (idx_rd_addr),
        .idx_rd_beats      (idx_rd_beats),
        .idx_rd_sline      (idx_rd_sline),
        .next_line_all     (next_line_all),
        .in_use_all        (in_use_all),
        .reads_idle        (reads_idle)
    );

    // Staging lines and entry buffers
    emp_idx_fill u_fill (
        .clk            (clk),
        .rst_n          (rst_n),
        .run            (walk_run),
        .wsum           (job_wsum),
        .idx64          (job_idx64),
        .off64          (job_off64),
        .rows           (job_rows),
        .setup_valid    (setup_valid),
        .setup_queue    (setup_queue),
        .setup_stream   (setup_stream),
        .setup_entry    (setup_entry),
        .flush          (walk_done),
        .rdq_stage_valid(rdq_stage_valid),
        .rdq_stage_line (rdq_stage_line),
        .rdq_r_data     (rdq_r_data),
        .rdq_r_err      (rdq_r_err),
        .next_line_all  (next_line_all),
        .in_use_all     (in_use_all),
        .free_valid     (free_valid),
        .free_queue     (free_queue),
        .free_stream    (free_stream),
        .off_pop        (off_pop),
        .ix_pop         (ix_pop),
        .wt_pop         (wt_pop),
        .off_valid      (off_valid),
        .off_err        (off_err),
        .off_data       (off_data),
        .ix_valid       (ix_valid),
        .ix_err         (ix_err),
        .ix_oob         (ix_oob),
        .ix_data        (ix_data),
        .wt_valid       (wt_valid),
        .wt_err         (wt_err),
        .wt_data        (wt_data),
        .busy           (fill_busy)
    );

    // Row items
    emp_idx_out u_out (
        .clk          (clk),
        .rst_n        (rst_n),
        .item_valid   (item_valid),
        .item_grant   (item_grant),
        .item_meta    (item_meta),
        .item_base    (job_row_base),
        .item_stride  (job_stride),
        .idx_row_valid(idx_row_valid),
        .idx_row_meta (idx_row_meta),
        .idx_row_addr (idx_row_addr),
        .idx_row_split(idx_row_split),
        .sched_row_pop(sched_row_pop)
    );

endmodule
