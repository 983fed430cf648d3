// Index streams. Up to four jobs per queue wait in the job RAMs in arrival
// order. Per queue, the offsets of the next jobs are read ahead into the
// queue's 16 staging lines, a splitter turns them into bag records (with the
// mean reciprocal from one shared core) and asks for each job's index and
// weight streams, and a walker turns bag records and indices into the queue's
// row stream, one item per cycle, which leaves through per-queue buffers.
module emp_idx (
    clk,
    rst_n,
    dfetch_job_valid,
    idx_job_ready,
    dfetch_job_jslot,
    dfetch_job_domain,
    dfetch_job_slot,
    dfetch_job_cacheable,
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
    sched_idx_room,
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
    sched_row_pop,
    dfetch_job_update,
    dfetch_job_adagrad,
    dfetch_job_out_addr
);

    `include "emp_defs.vh"
    `include "emp_idx_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire dfetch_job_valid;
    output wire idx_job_ready;
    input wire [JSLOT_W-1:0] dfetch_job_jslot;
    input wire [DOMAIN_W-1:0] dfetch_job_domain;
    input wire [SLOT_W-1:0] dfetch_job_slot;
    input wire dfetch_job_cacheable;
    input wire [CODE_W-1:0] dfetch_job_code;
    input wire [DETAIL_W-1:0] dfetch_job_detail;
    input wire [ADDR_W-1:0] dfetch_job_row_base;
    input wire [ROWS_W-1:0] dfetch_job_rows;
    input wire [STRIDE_W-1:0] dfetch_job_stride;
    input wire [DIM_W-1:0] dfetch_job_dim;
    input wire [FMT_W-1:0] dfetch_job_fmt;
    input wire [MODE_W-1:0] dfetch_job_mode;
    input wire dfetch_job_idx64;
    input wire dfetch_job_off64;
    input wire dfetch_job_oob_fault;
    input wire [COUNT_W-1:0] dfetch_job_num_bags;
    input wire [COUNT_W-1:0] dfetch_job_num_indices;
    input wire [ADDR_W-1:0] dfetch_job_index_addr;
    input wire [ADDR_W-1:0] dfetch_job_offset_addr;
    input wire [ADDR_W-1:0] dfetch_job_weight_addr;
    input wire [NUM_QUEUES-1:0] abort_q_stop;
    input wire rob_stop_valid;
    input wire [JSLOT_W-1:0] rob_stop_jslot;
    input wire [NUM_DOMAINS-1:0] sched_idx_room;
    output wire idx_rd_valid;
    input wire sched_idx_rd_ready;
    output wire [QUEUE_W-1:0] idx_rd_queue;
    output wire [DOMAIN_W-1:0] idx_rd_domain;
    output wire [ADDR_W-1:0] idx_rd_addr;
    output wire [CTL_BEATS_W-1:0] idx_rd_beats;
    output wire [STAGE_ID_W-1:0] idx_rd_sline;
    input wire [LINE_BITS-1:0] rdq_r_data;
    input wire rdq_r_err;
    input wire rdq_stage_valid;
    input wire [STAGE_ID_W-1:0] rdq_stage_line;
    output wire [NUM_QUEUES-1:0] idx_row_valid;
    output wire [NUM_QUEUES*RM_W-1:0] idx_row_meta;
    output wire [NUM_QUEUES*ADDR_W-1:0] idx_row_addr;
    output wire [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    input wire [NUM_QUEUES-1:0] sched_row_pop;
    input wire dfetch_job_update;
    input wire dfetch_job_adagrad;
    input wire [ADDR_W-1:0] dfetch_job_out_addr;

    // Registered stop inputs
    reg  [NUM_QUEUES-1:0] abort_s1;
    reg                   rob_stop_valid_s1;
    reg  [JSLOT_W-1:0]    rob_stop_jslot_s1;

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

    // Per-queue job pointers and walker outputs
    reg  [NUM_QUEUES*JPTR_W-1:0]  wr_ptr;
    reg  [NUM_QUEUES*JPTR_W-1:0]  off_ptr;
    wire [NUM_QUEUES*JPTR_W-1:0]  walk_ptr;
    wire [NUM_QUEUES*JPTR_W-1:0]  split_ptr;
    wire [NUM_QUEUES*JSEQ_W-1:0]  walk_seq;
    wire [NUM_QUEUES-1:0]         drain;
    wire [NUM_QUEUES-1:0]         drain_clear;
    wire [NUM_QUEUES-1:0]         walk_load_req;
    wire [NUM_QUEUES-1:0]         item_valid;
    wire [NUM_QUEUES-1:0]         item_grant;
    wire [NUM_QUEUES*RM_W-1:0]    item_meta;
    wire [NUM_QUEUES*ADDR_W-1:0]  item_base;
    wire [NUM_QUEUES*STRIDE_W-1:0] item_stride;

    // Job intake
    reg                               accept_en;
    reg  [NUM_QUEUES*DOMAIN_W-1:0]    queue_domain;
    reg  [NUM_JSLOTS*ROWS_W-1:0]      rows_all;
    reg  [NUM_JSLOTS-1:0]             job_bad;
    reg  [NUM_JSLOTS-1:0]             job_update;

    wire [QUEUE_W-1:0] in_queue = dfetch_job_jslot[JSLOT_W-1-:QUEUE_W];
    wire [JPTR_W-1:0]  in_count = wr_ptr[in_queue*JPTR_W+:JPTR_W] - walk_ptr[in_queue*JPTR_W+:JPTR_W];
    wire               job_take = dfetch_job_valid && idx_job_ready;

    assign idx_job_ready = accept_en && (in_count != JOBS_PER_QUEUE[JPTR_W-1:0]);

    wire [WALK_W-1:0] walk_in;
    assign walk_in[WALK_DOMAIN_LSB+:DOMAIN_W] = dfetch_job_domain;
    assign walk_in[WALK_CODE_LSB+:CODE_W] = dfetch_job_code;
    assign walk_in[WALK_DETAIL_LSB+:DETAIL_W] = dfetch_job_detail;
    assign walk_in[WALK_BASE_LSB+:ADDR_W] = dfetch_job_row_base;
    assign walk_in[WALK_STRIDE_LSB+:STRIDE_W] = dfetch_job_stride;
    assign walk_in[WALK_DIM_LSB+:DIM_W] = dfetch_job_dim;
    assign walk_in[WALK_FMT_LSB+:FMT_W] = dfetch_job_fmt;
    assign walk_in[WALK_MODE_LSB+:MODE_W] = dfetch_job_mode;
    assign walk_in[WALK_OOB_BIT] = dfetch_job_oob_fault;
    assign walk_in[WALK_BAGS_LSB+:COUNT_W] = dfetch_job_num_bags;
    assign walk_in[WALK_SLOT_LSB+:SLOT_W] = dfetch_job_slot;
    assign walk_in[WALK_CACHE_BIT] = dfetch_job_cacheable;
    assign walk_in[WALK_UPD_BIT] = dfetch_job_update;
    assign walk_in[WALK_STATE_BIT] = dfetch_job_adagrad;
    assign walk_in[WALK_GRAD_LSB+:ADDR_W] = dfetch_job_out_addr;

    wire [ARR_W-1:0] arr_in;
    assign arr_in[ARR_OADDR_LSB+:ADDR_W] = dfetch_job_offset_addr;
    assign arr_in[ARR_IADDR_LSB+:ADDR_W] = dfetch_job_index_addr;
    assign arr_in[ARR_WADDR_LSB+:ADDR_W] = dfetch_job_weight_addr;
    assign arr_in[ARR_BAGS_LSB+:COUNT_W] = dfetch_job_num_bags;
    assign arr_in[ARR_NIDX_LSB+:COUNT_W] = dfetch_job_num_indices;
    assign arr_in[ARR_IDX64_BIT] = dfetch_job_idx64;
    assign arr_in[ARR_OFF64_BIT] = dfetch_job_off64;
    assign arr_in[ARR_MODE_LSB+:MODE_W] = dfetch_job_mode;
    assign arr_in[ARR_BAD_BIT] = (dfetch_job_code != CODE_OK);

    integer q;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            accept_en <= 1'b0;
        end else begin
            accept_en <= 1'b1;
        end
    end

    // Job slot records: bad and update flags, row count for the bounds check
    genvar g;
    generate
        for (g = 0; g < NUM_JSLOTS; g = g + 1) begin : g_jslot
            localparam [JSLOT_W-1:0] JSLOT_ID = g;
            wire slot_take = job_take && (dfetch_job_jslot == JSLOT_ID);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    job_bad[g] <= 1'b0;
                    job_update[g] <= 1'b0;
                end else if (slot_take) begin
                    job_bad[g] <= (dfetch_job_code != CODE_OK);
                    job_update[g] <= dfetch_job_update;
                end
            end

            always @(posedge clk) begin
                if (slot_take) begin
                    rows_all[g*ROWS_W+:ROWS_W] <= dfetch_job_rows;
                end
            end
        end

        // Job pointers and domain per queue
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_intake
            localparam [QUEUE_W-1:0] QUEUE_ID = g;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    wr_ptr[g*JPTR_W+:JPTR_W] <= {JPTR_W{1'b0}};
                    queue_domain[g*DOMAIN_W+:DOMAIN_W] <= {DOMAIN_W{1'b0}};
                end else if (job_take && (in_queue == QUEUE_ID)) begin
                    wr_ptr[g*JPTR_W+:JPTR_W] <= wr_ptr[g*JPTR_W+:JPTR_W] + 1'b1;
                    queue_domain[g*DOMAIN_W+:DOMAIN_W] <= dfetch_job_domain;
                end
            end
        end
    endgenerate

    // Walk records: one walker load per cycle
    wire [NUM_QUEUES-1:0] load_grant;
    wire                  load_any;
    reg                   load_s1;
    reg  [QUEUE_W-1:0]    load_queue_s1;
    reg  [QUEUE_W-1:0]    load_queue;
    wire [WALK_W-1:0]     walk_out;

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_load_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (walk_load_req),
        .advance(load_any),
        .grant  (load_grant),
        .any    (load_any)
    );

    always @(*) begin
        load_queue = {QUEUE_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            load_queue = load_queue | ({QUEUE_W{load_grant[q]}} & q[QUEUE_W-1:0]);
        end
    end

    emp_ram_1r1w #(
        .WIDTH (WALK_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_walk_jobs (
        .clk  (clk),
        .re   (load_any),
        .raddr({load_queue, walk_seq[load_queue*JSEQ_W+:JSEQ_W]}),
        .rdata(walk_out),
        .we   (job_take),
        .waddr(dfetch_job_jslot),
        .wdata(walk_in)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            load_s1 <= 1'b0;
            load_queue_s1 <= {QUEUE_W{1'b0}};
        end else begin
            load_s1 <= load_any;
            load_queue_s1 <= load_queue;
        end
    end

    // Setup requests
    wire [NUM_QUEUES-1:0]        split_load_req;
    wire [NUM_QUEUES-1:0]        off_req;
    wire [NUM_QUEUES-1:0]        idx_req;
    wire [NUM_QUEUES-1:0]        wgt_req;
    wire [NUM_QUEUES-1:0]        load_ack;
    wire [NUM_QUEUES-1:0]        off_ack;
    wire [NUM_QUEUES-1:0]        idx_ack;
    wire [NUM_QUEUES-1:0]        wgt_ack;
    wire [NUM_QUEUES-1:0]        pend_idx;
    wire [NUM_QUEUES-1:0]        pend_wgt;
    wire [NUM_QUEUES-1:0]        pend_wsum;
    wire [NUM_QUEUES*OFS_W-1:0]  pend_start;
    wire [NUM_QUEUES*JSEQ_W-1:0] split_seq;
    wire [NUM_QUEUES*JSEQ_W-1:0] off_seq;
    wire [NUM_QUEUES-1:0]        off_skip;
    wire [NUM_QUEUES-1:0]        setup_busy;
    wire [NUM_QUEUES-1:0]        off_free;
    wire [NUM_QUEUES-1:0]        idx_free;
    wire [NUM_QUEUES-1:0]        wgt_free;
    wire [NUM_QUEUES-1:0]        rings_idle;
    wire [NUM_QUEUES-1:0]        layout_wsum;
    wire [NUM_QUEUES-1:0]        fetch_clear;
    wire [NUM_QUEUES-1:0]        fill_clear;

    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_ctl
            localparam [QUEUE_W-1:0] GQ = g;
            wire [JPTR_W-1:0] off_at = off_ptr[g*JPTR_W+:JPTR_W];
            wire [JPTR_W-1:0] walk_at = walk_ptr[g*JPTR_W+:JPTR_W];
            wire              off_waiting = (off_at != wr_ptr[g*JPTR_W+:JPTR_W]);
            wire              off_cut = drain[g] && (off_at == walk_at);

            assign walk_seq[g*JSEQ_W+:JSEQ_W] = walk_at[JSEQ_W-1:0];
            assign split_seq[g*JSEQ_W+:JSEQ_W] = split_ptr[g*JPTR_W+:JSEQ_W];
            assign off_seq[g*JSEQ_W+:JSEQ_W] = off_at[JSEQ_W-1:0];

            // Offsets of the next job in ring order, skipping malformed and drained jobs
            assign off_skip[g] = off_waiting && (off_cut || job_bad[{GQ, off_at[JSEQ_W-1:0]}]);
            assign off_req[g] = off_waiting && !off_skip[g] && off_free[g] && !abort_s1[g];

            // Index and weight streams once the rings can take the job's layout
            assign idx_req[g] = pend_idx[g] && idx_free[g] && !abort_s1[g] &&
                                ((layout_wsum[g] == pend_wsum[g]) || rings_idle[g]);
            assign wgt_req[g] = pend_wgt[g] && !pend_idx[g] && wgt_free[g] && layout_wsum[g] && !abort_s1[g];

            assign drain_clear[g] = !setup_busy[g] && (off_at != walk_at) &&
                                    (split_ptr[g*JPTR_W+:JPTR_W] != walk_at) && fetch_clear[g] && fill_clear[g];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    off_ptr[g*JPTR_W+:JPTR_W] <= {JPTR_W{1'b0}};
                end else if (off_ack[g] || off_skip[g]) begin
                    off_ptr[g*JPTR_W+:JPTR_W] <= off_at + 1'b1;
                end
            end
        end
    endgenerate

    // Stream setup
    wire                setup_valid;
    wire [QUEUE_W-1:0]  setup_queue;
    wire [STREAM_W-1:0] setup_stream;
    wire [JSEQ_W-1:0]   setup_seq;
    wire [LADDR_W-1:0]  setup_line;
    wire [LINES_W-1:0]  setup_lines;
    wire [ENTRY_W-1:0]  setup_first;
    wire [ENTRY_W-1:0]  setup_last;
    wire                setup_wide;
    wire                setup_wsum;
    wire                job_valid;
    wire [QUEUE_W-1:0]  job_queue;
    wire [JSEQ_W-1:0]   job_seq;
    wire [COUNT_W-1:0]  job_num_bags;
    wire [COUNT_W-1:0]  job_num_indices;
    wire [MODE_W-1:0]   job_mode;
    wire                job_is_bad;

    emp_idx_setup u_setup (
        .clk            (clk),
        .rst_n          (rst_n),
        .job_we         (job_take),
        .job_waddr      (dfetch_job_jslot),
        .job_wdata      (arr_in),
        .load_req       (split_load_req),
        .off_req        (off_req),
        .idx_req        (idx_req),
        .wgt_req        (wgt_req),
        .load_seq       (split_seq),
        .off_seq        (off_seq),
        .pend_seq       (split_seq),
        .pend_start     (pend_start),
        .load_ack       (load_ack),
        .off_ack        (off_ack),
        .idx_ack        (idx_ack),
        .wgt_ack        (wgt_ack),
        .drain          (drain),
        .walk_seq       (walk_seq),
        .wr_valid       (setup_valid),
        .wr_queue       (setup_queue),
        .wr_stream      (setup_stream),
        .wr_seq         (setup_seq),
        .wr_line        (setup_line),
        .wr_lines       (setup_lines),
        .wr_first       (setup_first),
        .wr_last        (setup_last),
        .wr_wide        (setup_wide),
        .wr_wsum        (setup_wsum),
        .job_valid      (job_valid),
        .job_queue      (job_queue),
        .job_seq        (job_seq),
        .job_num_bags   (job_num_bags),
        .job_num_indices(job_num_indices),
        .job_mode       (job_mode),
        .job_bad        (job_is_bad),
        .busy           (setup_busy)
    );

    // Array reads
    wire                free_valid;
    wire [QUEUE_W-1:0]  free_queue;
    wire [STREAM_W-1:0] free_stream;
    wire                alloc_valid;
    wire [QUEUE_W-1:0]  alloc_queue;
    wire [RING_W-1:0]   alloc_pos;
    wire [2:0]          alloc_count;
    wire [JSEQ_W-1:0]   alloc_seq;
    wire                alloc_head;
    wire [ENTRY_W-1:0]  alloc_first;
    wire                alloc_tail;
    wire [ENTRY_W-1:0]  alloc_last;
    wire                alloc_wide;
    wire [LADDR_W-1:0]  alloc_line;
    wire [NUM_STREAMS*USE_W-1:0] in_use_all;
    wire                ring_reset;

    emp_idx_fetch u_fetch (
        .clk               (clk),
        .rst_n             (rst_n),
        .setup_valid       (setup_valid),
        .setup_queue       (setup_queue),
        .setup_stream      (setup_stream),
        .setup_seq         (setup_seq),
        .setup_line        (setup_line),
        .setup_lines       (setup_lines),
        .setup_first       (setup_first),
        .setup_last        (setup_last),
        .setup_wide        (setup_wide),
        .setup_wsum        (setup_wsum),
        .drain             (drain),
        .walk_seq          (walk_seq),
        .abort             (abort_s1),
        .queue_domain      (queue_domain),
        .sched_idx_room    (sched_idx_room),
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
        .alloc_valid       (alloc_valid),
        .alloc_queue       (alloc_queue),
        .alloc_pos         (alloc_pos),
        .alloc_count       (alloc_count),
        .alloc_seq         (alloc_seq),
        .alloc_head        (alloc_head),
        .alloc_first       (alloc_first),
        .alloc_tail        (alloc_tail),
        .alloc_last        (alloc_last),
        .alloc_wide        (alloc_wide),
        .alloc_line        (alloc_line),
        .in_use_all        (in_use_all),
        .layout_wsum       (layout_wsum),
        .ring_reset        (ring_reset),
        .off_free          (off_free),
        .idx_free          (idx_free),
        .wgt_free          (wgt_free),
        .rings_idle        (rings_idle),
        .clear             (fetch_clear)
    );

    // Staging lines and entry buffers
    wire [NUM_QUEUES-1:0]             off_valid;
    wire [NUM_QUEUES*OFF_ENTRY_W-1:0] off_head;
    wire [NUM_QUEUES-1:0]             off_pop;
    wire [NUM_QUEUES-1:0]             ix_valid;
    wire [NUM_QUEUES*IX_ENTRY_W-1:0]  ix_head;
    wire [NUM_QUEUES-1:0]             ix_pop;
    wire [NUM_QUEUES-1:0]             wt_valid;
    wire [NUM_QUEUES*WT_ENTRY_W-1:0]  wt_head;
    wire [NUM_QUEUES-1:0]             wt_pop;

    emp_idx_fill u_fill (
        .clk             (clk),
        .rst_n           (rst_n),
        .alloc_valid     (alloc_valid),
        .alloc_queue     (alloc_queue),
        .alloc_pos       (alloc_pos),
        .alloc_count     (alloc_count),
        .alloc_seq       (alloc_seq),
        .alloc_head      (alloc_head),
        .alloc_first     (alloc_first),
        .alloc_tail      (alloc_tail),
        .alloc_last      (alloc_last),
        .alloc_wide      (alloc_wide),
        .alloc_line      (alloc_line),
        .ring_reset      (ring_reset),
        .ring_reset_queue(setup_queue),
        .layout_wsum     (layout_wsum),
        .in_use_all      (in_use_all),
        .rows_all        (rows_all),
        .drain           (drain),
        .walk_seq        (walk_seq),
        .rdq_stage_valid (rdq_stage_valid),
        .rdq_stage_line  (rdq_stage_line),
        .rdq_r_data      (rdq_r_data),
        .rdq_r_err       (rdq_r_err),
        .free_valid      (free_valid),
        .free_queue      (free_queue),
        .free_stream     (free_stream),
        .off_pop         (off_pop),
        .ix_pop          (ix_pop),
        .wt_pop          (wt_pop),
        .off_valid       (off_valid),
        .off_head        (off_head),
        .ix_valid        (ix_valid),
        .ix_head         (ix_head),
        .wt_valid        (wt_valid),
        .wt_head         (wt_head),
        .clear           (fill_clear)
    );

    // Mean reciprocals: one shared core, tagged with queue and record slot
    wire [NUM_QUEUES-1:0]           rec_req;
    wire [NUM_QUEUES-1:0]           rec_grant;
    wire                            rec_any;
    wire [NUM_QUEUES*LEN_W-1:0]     rec_len;
    wire [NUM_QUEUES*BAG_PTR_W-1:0] rec_slot;
    reg  [LEN_W-1:0]                recip_len;
    reg  [RECIP_TAG_W-1:0]          recip_tag;
    reg  [RECIP_LATENCY*RECIP_TAG_W-1:0] tag_pipe;
    wire                            recip_valid;
    wire [FP_W-1:0]                 recip_value;
    wire [QUEUE_W-1:0]              done_queue = tag_pipe[(RECIP_LATENCY-1)*RECIP_TAG_W+BAG_PTR_W+:QUEUE_W];
    wire [BAG_PTR_W-1:0]            done_slot = tag_pipe[(RECIP_LATENCY-1)*RECIP_TAG_W+:BAG_PTR_W];

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_recip_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (rec_req),
        .advance(rec_any),
        .grant  (rec_grant),
        .any    (rec_any)
    );

    always @(*) begin
        recip_len = {LEN_W{1'b0}};
        recip_tag = {RECIP_TAG_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            recip_len = recip_len | ({LEN_W{rec_grant[q]}} & rec_len[q*LEN_W+:LEN_W]);
            recip_tag = recip_tag | ({RECIP_TAG_W{rec_grant[q]}} & {q[QUEUE_W-1:0], rec_slot[q*BAG_PTR_W+:BAG_PTR_W]});
        end
    end

    emp_fp32_recip #(
        .LATENCY(RECIP_LATENCY)
    ) u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rec_any),
        .len      (recip_len),
        .out_valid(recip_valid),
        .recip    (recip_value)
    );

    always @(posedge clk) begin
        tag_pipe <= {tag_pipe[(RECIP_LATENCY-1)*RECIP_TAG_W-1:0], recip_tag};
    end

    // Splitters and walkers
    wire [NUM_QUEUES-1:0]              bag_present;
    wire [NUM_QUEUES-1:0]              bag_done;
    wire [NUM_QUEUES*BAG_ENTRY_W-1:0]  bag_head;
    wire [NUM_QUEUES-1:0]              bag_pop;

    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_queue
            localparam [QUEUE_W-1:0] GQ = g;
            wire split_update = job_update[{GQ, split_seq[g*JSEQ_W+:JSEQ_W]}];

            emp_idx_split u_split (
                .clk            (clk),
                .rst_n          (rst_n),
                .abort          (abort_s1[g]),
                .drain          (drain[g]),
                .walk_ptr       (walk_ptr[g*JPTR_W+:JPTR_W]),
                .wr_ptr         (wr_ptr[g*JPTR_W+:JPTR_W]),
                .split_ptr      (split_ptr[g*JPTR_W+:JPTR_W]),
                .load_req       (split_load_req[g]),
                .load_ack       (load_ack[g]),
                .job_valid      (job_valid && (job_queue == g)),
                .job_seq        (job_seq),
                .job_num_bags   (job_num_bags),
                .job_num_indices(job_num_indices),
                .job_mode       (job_mode),
                .job_bad        (job_is_bad),
                .job_update     (split_update),
                .pend_idx       (pend_idx[g]),
                .pend_wgt       (pend_wgt[g]),
                .pend_start     (pend_start[g*OFS_W+:OFS_W]),
                .pend_wsum      (pend_wsum[g]),
                .idx_ack        (idx_ack[g]),
                .wgt_ack        (wgt_ack[g]),
                .off_valid      (off_valid[g]),
                .off_head       (off_head[g*OFF_ENTRY_W+:OFF_ENTRY_W]),
                .off_pop        (off_pop[g]),
                .rec_req        (rec_req[g]),
                .rec_len        (rec_len[g*LEN_W+:LEN_W]),
                .rec_slot       (rec_slot[g*BAG_PTR_W+:BAG_PTR_W]),
                .rec_grant      (rec_grant[g]),
                .done_valid     (recip_valid && (done_queue == g)),
                .done_slot      (done_slot),
                .done_recip     (recip_value),
                .bag_present    (bag_present[g]),
                .bag_done       (bag_done[g]),
                .bag_head       (bag_head[g*BAG_ENTRY_W+:BAG_ENTRY_W]),
                .bag_pop        (bag_pop[g])
            );

            // Offsets of a drained job still at the head hold back its END
            wire off_held = off_valid[g] &&
                            (off_head[g*OFF_ENTRY_W+OFF_ENTRY_W-1-:JSEQ_W] == walk_seq[g*JSEQ_W+:JSEQ_W]);

            emp_idx_walk #(
                .QUEUE(g)
            ) u_walk (
                .clk           (clk),
                .rst_n         (rst_n),
                .wr_ptr        (wr_ptr[g*JPTR_W+:JPTR_W]),
                .load_req      (walk_load_req[g]),
                .load_ack      (load_grant[g]),
                .load_valid    (load_s1 && (load_queue_s1 == g)),
                .load_job      (walk_out),
                .abort         (abort_s1[g]),
                .rob_stop_valid(rob_stop_valid_s1),
                .rob_stop_jslot(rob_stop_jslot_s1),
                .bag_present   (bag_present[g]),
                .bag_done      (bag_done[g]),
                .bag_head      (bag_head[g*BAG_ENTRY_W+:BAG_ENTRY_W]),
                .bag_pop       (bag_pop[g]),
                .ix_valid      (ix_valid[g]),
                .ix_head       (ix_head[g*IX_ENTRY_W+:IX_ENTRY_W]),
                .ix_pop        (ix_pop[g]),
                .wt_valid      (wt_valid[g]),
                .wt_head       (wt_head[g*WT_ENTRY_W+:WT_ENTRY_W]),
                .wt_pop        (wt_pop[g]),
                .drain_clear   (drain_clear[g] && !off_held),
                .walk_ptr      (walk_ptr[g*JPTR_W+:JPTR_W]),
                .drain         (drain[g]),
                .item_valid    (item_valid[g]),
                .item_grant    (item_grant[g]),
                .item_meta     (item_meta[g*RM_W+:RM_W]),
                .item_base     (item_base[g*ADDR_W+:ADDR_W]),
                .item_stride   (item_stride[g*STRIDE_W+:STRIDE_W])
            );
        end
    endgenerate

    // Row items
    emp_idx_out u_out (
        .clk          (clk),
        .rst_n        (rst_n),
        .item_valid   (item_valid),
        .item_grant   (item_grant),
        .item_meta    (item_meta),
        .item_base    (item_base),
        .item_stride  (item_stride),
        .abort        (abort_s1),
        .idx_row_valid(idx_row_valid),
        .idx_row_meta (idx_row_meta),
        .idx_row_addr (idx_row_addr),
        .idx_row_split(idx_row_split),
        .sched_row_pop(sched_row_pop)
    );

endmodule
