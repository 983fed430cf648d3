// Descriptor fetcher. Each enabled queue prefetches up to two descriptors in
// ring order into its own two descriptor slots, one 64-byte read each, round
// robin between queues. When the head descriptor has landed and the queue's
// next job slot is free, it becomes a job: HEAD moves on at that point and the
// descriptor goes through the validation pipeline to the job broadcast.
module emp_dfetch (
    clk,
    rst_n,
    regs_q_ring_base,
    regs_q_cpl_base,
    regs_q_log2size,
    regs_q_domain,
    regs_q_oob_fault,
    regs_q_enable,
    regs_q_tail,
    regs_w_base,
    regs_w_size,
    regs_s_base,
    regs_s_rows,
    regs_s_stride,
    regs_s_dim,
    regs_s_fmt,
    regs_s_cacheable,
    regs_s_valid,
    abort_q_stop,
    dfetch_q_head,
    dfetch_q_busy,
    dfetch_rd_valid,
    sched_dfetch_rd_ready,
    dfetch_rd_queue,
    dfetch_rd_domain,
    dfetch_rd_addr,
    dfetch_rd_dslot,
    sched_dfetch_room,
    rdq_r_data,
    rdq_r_err,
    rdq_desc_valid,
    rdq_desc_dslot,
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
    dfetch_job_out_addr,
    dfetch_job_out_bf16,
    dfetch_job_cookie,
    dfetch_job_cpl_addr,
    dfetch_job_phase,
    wr_cpl_valid,
    wr_cpl_jslot,
    dfetch_job_update,
    dfetch_job_adagrad,
    dfetch_job_lr,
    dfetch_job_eps,
    regs_s_update,
    regs_s_state
);

    `include "emp_defs.vh"

    // Update jobs
    output wire dfetch_job_update;
    output wire dfetch_job_adagrad;
    output wire [FP_W-1:0] dfetch_job_lr;
    output wire [FP_W-1:0] dfetch_job_eps;
    input wire [NUM_SLOTS-1:0] regs_s_update;
    input wire [NUM_SLOTS-1:0] regs_s_state;

    localparam FETCH_CNT_W = 2;
    localparam DSEL_W = DSLOT_W - QUEUE_W;
    localparam DESC_SHIFT = $clog2(DESC_BYTES);
    localparam [FETCH_CNT_W-1:0] PREFETCH_MAX = DSLOTS_PER_QUEUE;

    input wire clk;
    input wire rst_n;
    input wire [NUM_QUEUES*ADDR_W-1:0] regs_q_ring_base;
    input wire [NUM_QUEUES*ADDR_W-1:0] regs_q_cpl_base;
    input wire [NUM_QUEUES*RING_LOG2_W-1:0] regs_q_log2size;
    input wire [NUM_QUEUES*DOMAIN_W-1:0] regs_q_domain;
    input wire [NUM_QUEUES-1:0] regs_q_oob_fault;
    input wire [NUM_QUEUES-1:0] regs_q_enable;
    input wire [NUM_QUEUES*RING_PTR_W-1:0] regs_q_tail;
    input wire [NUM_WINDOWS*ADDR_W-1:0] regs_w_base;
    input wire [NUM_WINDOWS*ADDR_W-1:0] regs_w_size;
    input wire [NUM_SLOTS*ADDR_W-1:0] regs_s_base;
    input wire [NUM_SLOTS*ROWS_W-1:0] regs_s_rows;
    input wire [NUM_SLOTS*STRIDE_W-1:0] regs_s_stride;
    input wire [NUM_SLOTS*DIM_W-1:0] regs_s_dim;
    input wire [NUM_SLOTS*FMT_W-1:0] regs_s_fmt;
    input wire [NUM_SLOTS-1:0] regs_s_cacheable;
    input wire [NUM_SLOTS-1:0] regs_s_valid;
    input wire [NUM_QUEUES-1:0] abort_q_stop;
    output reg [NUM_QUEUES*RING_PTR_W-1:0] dfetch_q_head;
    output reg [NUM_QUEUES-1:0] dfetch_q_busy;
    output reg dfetch_rd_valid;
    input wire sched_dfetch_rd_ready;
    output reg [QUEUE_W-1:0] dfetch_rd_queue;
    output reg [DOMAIN_W-1:0] dfetch_rd_domain;
    output reg [ADDR_W-1:0] dfetch_rd_addr;
    output reg [DSLOT_W-1:0] dfetch_rd_dslot;
    input wire [NUM_DOMAINS-1:0] sched_dfetch_room;
    input wire [LINE_BITS-1:0] rdq_r_data;
    input wire rdq_r_err;
    input wire rdq_desc_valid;
    input wire [DSLOT_W-1:0] rdq_desc_dslot;
    output wire dfetch_job_valid;
    input wire idx_job_ready;
    output wire [JSLOT_W-1:0] dfetch_job_jslot;
    output wire [DOMAIN_W-1:0] dfetch_job_domain;
    output wire [SLOT_W-1:0] dfetch_job_slot;
    output wire dfetch_job_cacheable;
    output wire [CODE_W-1:0] dfetch_job_code;
    output wire [DETAIL_W-1:0] dfetch_job_detail;
    output wire [ADDR_W-1:0] dfetch_job_row_base;
    output wire [ROWS_W-1:0] dfetch_job_rows;
    output wire [STRIDE_W-1:0] dfetch_job_stride;
    output wire [DIM_W-1:0] dfetch_job_dim;
    output wire [FMT_W-1:0] dfetch_job_fmt;
    output wire [MODE_W-1:0] dfetch_job_mode;
    output wire dfetch_job_idx64;
    output wire dfetch_job_off64;
    output wire dfetch_job_oob_fault;
    output wire [COUNT_W-1:0] dfetch_job_num_bags;
    output wire [COUNT_W-1:0] dfetch_job_num_indices;
    output wire [ADDR_W-1:0] dfetch_job_index_addr;
    output wire [ADDR_W-1:0] dfetch_job_offset_addr;
    output wire [ADDR_W-1:0] dfetch_job_weight_addr;
    output wire [ADDR_W-1:0] dfetch_job_out_addr;
    output wire dfetch_job_out_bf16;
    output wire [COOKIE_W-1:0] dfetch_job_cookie;
    output wire [ADDR_W-1:0] dfetch_job_cpl_addr;
    output wire dfetch_job_phase;
    input wire wr_cpl_valid;
    input wire [JSLOT_W-1:0] wr_cpl_jslot;

    integer i;

    // Per queue ring state
    reg  [NUM_QUEUES-1:0]               enable_seen;
    reg  [NUM_QUEUES-1:0]               run_prev;
    reg  [NUM_QUEUES*RING_PTR_W-1:0]    head;
    reg  [NUM_QUEUES*RING_PTR_W-1:0]    next_fetch;
    reg  [NUM_QUEUES*FETCH_CNT_W-1:0]   fetch_count;
    reg  [NUM_QUEUES-1:0]               head_sel;
    reg  [NUM_QUEUES-1:0]               phase;
    reg  [NUM_QUEUES*JSEQ_W-1:0]        job_seq;
    reg  [NUM_JSLOTS-1:0]               job_busy;

    // Per descriptor slot state
    reg  [NUM_DSLOTS-1:0]               ds_busy;
    reg  [NUM_DSLOTS-1:0]               ds_full;
    reg  [NUM_DSLOTS-1:0]               ds_err;
    reg  [NUM_DSLOTS-1:0]               ds_drop;

    // Pipeline advance, shared by every validation stage
    wire advance = !dfetch_job_valid || idx_job_ready;

    // ------------------------------------------------------------------
    // Room for descriptor reads per domain

    // A pick reaches emp_sched two cycles later, and the scheduler's room bit
    // already allows for the one read on offer now. We therefore also hold
    // back the domain of the pick waiting in the request stage, so every offer
    // finds room and is taken in the cycle it is made.
    reg                    pick_valid;
    reg  [QUEUE_W-1:0]     pick_queue;
    wire [DOMAIN_W-1:0]    pick_domain = regs_q_domain[pick_queue*DOMAIN_W +: DOMAIN_W];
    wire [NUM_DOMAINS-1:0] pick_onehot = pick_valid ? ({{(NUM_DOMAINS-1){1'b0}}, 1'b1} << pick_domain) :
                                         {NUM_DOMAINS{1'b0}};
    wire [NUM_DOMAINS-1:0] fetch_room = sched_dfetch_room & ~pick_onehot;

    // ------------------------------------------------------------------
    // Queue conditions

    reg  [NUM_QUEUES-1:0]            q_rise;
    reg  [NUM_QUEUES-1:0]            q_drop;
    reg  [NUM_QUEUES-1:0]            fetch_req;
    reg  [NUM_QUEUES-1:0]            job_req;
    reg  [NUM_QUEUES*RING_PTR_W-1:0] ring_mask;
    reg  [NUM_QUEUES*DSEL_W-1:0]     fetch_sel;
    reg  [RING_PTR_W-1:0]            q_head;
    reg  [RING_PTR_W-1:0]            q_tail;
    reg  [FETCH_CNT_W-1:0]           q_count;

    always @* begin
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            q_head  = head[i*RING_PTR_W +: RING_PTR_W];
            q_tail  = regs_q_tail[i*RING_PTR_W +: RING_PTR_W];
            q_count = fetch_count[i*FETCH_CNT_W +: FETCH_CNT_W];
            ring_mask[i*RING_PTR_W +: RING_PTR_W] = ~({RING_PTR_W{1'b1}} << regs_q_log2size[i*RING_LOG2_W +: RING_LOG2_W]);
            fetch_sel[i*DSEL_W +: DSEL_W] = head_sel[i] ^ q_count[0];

            q_rise[i] = regs_q_enable[i] && !enable_seen[i];
            q_drop[i] = !regs_q_enable[i] || abort_q_stop[i];

            // The requests use run_prev, the enable and stop of the cycle before, to
            // keep the late abort_q_stop and regs_q_enable inputs off the arbiters.
            // A queue that stops in this cycle can still win, and its grant is then
            // dropped by q_drop, so the other queues lose that one cycle.
            fetch_req[i] = run_prev[i] && fetch_room[regs_q_domain[i*DOMAIN_W +: DOMAIN_W]] &&
                           (q_count != PREFETCH_MAX) &&
                           (next_fetch[i*RING_PTR_W +: RING_PTR_W] != q_tail) &&
                           !ds_busy[{i[QUEUE_W-1:0], fetch_sel[i*DSEL_W +: DSEL_W]}] &&
                           !ds_full[{i[QUEUE_W-1:0], fetch_sel[i*DSEL_W +: DSEL_W]}];

            job_req[i] = run_prev[i] && (q_count != {FETCH_CNT_W{1'b0}}) && (q_head != q_tail) &&
                         ds_full[{i[QUEUE_W-1:0], head_sel[i]}] &&
                         !job_busy[{i[QUEUE_W-1:0], job_seq[i*JSEQ_W +: JSEQ_W]}];

            dfetch_q_head[i*RING_PTR_W +: RING_PTR_W] = q_rise[i] ? {RING_PTR_W{1'b0}} : q_head;
            dfetch_q_busy[i] = (|job_busy[i*JOBS_PER_QUEUE +: JOBS_PER_QUEUE]) ||
                               (|ds_busy[i*DSLOTS_PER_QUEUE +: DSLOTS_PER_QUEUE]);
        end
    end

    // ------------------------------------------------------------------
    // Descriptor reads: arbitration stage, then the request register

    reg  [DSLOT_W-1:0]     pick_dslot;
    reg  [RING_PTR_W-1:0]  pick_index;

    wire [NUM_QUEUES-1:0]  fetch_grant;
    wire                   fetch_any;
    wire                   issue_load = pick_valid && (!dfetch_rd_valid || sched_dfetch_rd_ready);
    wire                   fetch_stop = |(fetch_grant & q_drop);
    wire                   pick_load  = fetch_any && (!pick_valid || issue_load) && !fetch_stop;
    reg  [QUEUE_W-1:0]     fetch_queue;

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_fetch_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (fetch_req),
        .advance(pick_load),
        .grant  (fetch_grant),
        .any    (fetch_any)
    );

    always @* begin
        fetch_queue = {QUEUE_W{1'b0}};
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            fetch_queue = fetch_queue | ({QUEUE_W{fetch_grant[i]}} & i[QUEUE_W-1:0]);
        end
    end

    wire [DSLOT_W-1:0] fetch_dslot = {fetch_queue, fetch_sel[fetch_queue*DSEL_W+:DSEL_W]};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pick_valid      <= 1'b0;
            dfetch_rd_valid <= 1'b0;
        end else begin
            if (pick_load) begin
                pick_valid <= 1'b1;
            end else if (issue_load) begin
                pick_valid <= 1'b0;
            end
            if (issue_load) begin
                dfetch_rd_valid <= 1'b1;
            end else if (sched_dfetch_rd_ready) begin
                dfetch_rd_valid <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (pick_load) begin
            pick_queue <= fetch_queue;
            pick_dslot <= fetch_dslot;
            pick_index <= next_fetch[fetch_queue*RING_PTR_W +: RING_PTR_W];
        end
        if (issue_load) begin
            dfetch_rd_queue  <= pick_queue;
            dfetch_rd_domain <= regs_q_domain[pick_queue*DOMAIN_W +: DOMAIN_W];
            dfetch_rd_addr   <= regs_q_ring_base[pick_queue*ADDR_W +: ADDR_W] +
                                {{(ADDR_W-RING_PTR_W-DESC_SHIFT){1'b0}}, pick_index, {DESC_SHIFT{1'b0}}};
            dfetch_rd_dslot  <= pick_dslot;
        end
    end

    // ------------------------------------------------------------------
    // Job selection: the head descriptor of one queue enters validation

    wire [NUM_QUEUES-1:0] job_grant;
    wire                  job_any;
    wire                  job_stop = |(job_grant & q_drop);
    wire                  job_fire = job_any && advance && !job_stop;
    reg  [QUEUE_W-1:0]    job_queue;

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_job_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (job_req),
        .advance(job_fire),
        .grant  (job_grant),
        .any    (job_any)
    );

    always @* begin
        job_queue = {QUEUE_W{1'b0}};
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            job_queue = job_queue | ({QUEUE_W{job_grant[i]}} & i[QUEUE_W-1:0]);
        end
    end

    wire [DSLOT_W-1:0] job_dslot = {job_queue, head_sel[job_queue]};
    wire [JSLOT_W-1:0] job_jslot = {job_queue, job_seq[job_queue*JSEQ_W +: JSEQ_W]};
    wire [LINE_BITS-1:0] desc_s1;

    emp_ram_1r1w #(
        .WIDTH (LINE_BITS),
        .DEPTH (NUM_DSLOTS),
        .ADDR_W(DSLOT_W)
    ) u_desc_ram (
        .clk  (clk),
        .re   (job_fire),
        .raddr(job_dslot),
        .rdata(desc_s1),
        .we   (rdq_desc_valid),
        .waddr(rdq_desc_dslot),
        .wdata(rdq_r_data)
    );

    reg                    valid_s1;
    reg  [QUEUE_W-1:0]     queue_s1;
    reg  [JSLOT_W-1:0]     jslot_s1;
    reg  [DOMAIN_W-1:0]    domain_s1;
    reg  [RING_PTR_W-1:0]  index_s1;
    reg                    phase_s1;
    reg                    err_s1;
    reg                    oob_fault_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s1 <= 1'b0;
        end else if (advance) begin
            valid_s1 <= job_fire;
        end
    end

    always @(posedge clk) begin
        if (job_fire) begin
            queue_s1     <= job_queue;
            jslot_s1     <= job_jslot;
            domain_s1    <= regs_q_domain[job_queue*DOMAIN_W +: DOMAIN_W];
            index_s1     <= head[job_queue*RING_PTR_W +: RING_PTR_W];
            phase_s1     <= phase[job_queue];
            err_s1       <= ds_err[job_dslot];
            oob_fault_s1 <= regs_q_oob_fault[job_queue];
        end
    end

    // ------------------------------------------------------------------
    // Queue and slot state

    reg [NUM_QUEUES*RING_PTR_W-1:0]  head_next;
    reg [NUM_QUEUES*RING_PTR_W-1:0]  fetch_next;
    reg [NUM_QUEUES*FETCH_CNT_W-1:0] count_next;
    reg [NUM_QUEUES-1:0]             phase_next;
    reg [RING_PTR_W-1:0]             head_step;

    always @* begin
        head_next  = head;
        fetch_next = next_fetch;
        count_next = fetch_count;
        phase_next = phase;
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            head_step = (head[i*RING_PTR_W+:RING_PTR_W] + 1'b1) & ring_mask[i*RING_PTR_W+:RING_PTR_W];
            if (pick_load && fetch_grant[i]) begin
                fetch_next[i*RING_PTR_W +: RING_PTR_W] =
                    (next_fetch[i*RING_PTR_W +: RING_PTR_W] + 1'b1) & ring_mask[i*RING_PTR_W +: RING_PTR_W];
                count_next[i*FETCH_CNT_W +: FETCH_CNT_W] = count_next[i*FETCH_CNT_W +: FETCH_CNT_W] + 1'b1;
            end
            if (job_fire && job_grant[i]) begin
                head_next[i*RING_PTR_W +: RING_PTR_W] = head_step;
                count_next[i*FETCH_CNT_W +: FETCH_CNT_W] = count_next[i*FETCH_CNT_W +: FETCH_CNT_W] - 1'b1;
                if (head_step == {RING_PTR_W{1'b0}}) begin
                    phase_next[i] = ~phase[i];
                end
            end

            // Disable or stop drops the prefetched descriptors. An enable
            // rise restarts the ring, which is idle by then.
            if (q_rise[i]) begin
                head_next[i*RING_PTR_W +: RING_PTR_W]    = {RING_PTR_W{1'b0}};
                fetch_next[i*RING_PTR_W +: RING_PTR_W]   = {RING_PTR_W{1'b0}};
                count_next[i*FETCH_CNT_W +: FETCH_CNT_W] = {FETCH_CNT_W{1'b0}};
                phase_next[i] = 1'b1;
            end else if (q_drop[i]) begin
                fetch_next[i*RING_PTR_W +: RING_PTR_W]   = head[i*RING_PTR_W +: RING_PTR_W];
                count_next[i*FETCH_CNT_W +: FETCH_CNT_W] = {FETCH_CNT_W{1'b0}};
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            enable_seen <= {NUM_QUEUES{1'b0}};
            run_prev    <= {NUM_QUEUES{1'b0}};
            head        <= {NUM_QUEUES*RING_PTR_W{1'b0}};
            next_fetch  <= {NUM_QUEUES*RING_PTR_W{1'b0}};
            fetch_count <= {NUM_QUEUES*FETCH_CNT_W{1'b0}};
            head_sel    <= {NUM_QUEUES{1'b0}};
            phase       <= {NUM_QUEUES{1'b0}};
            job_seq     <= {NUM_QUEUES*JSEQ_W{1'b0}};
        end else begin
            enable_seen <= regs_q_enable;
            run_prev    <= regs_q_enable & ~abort_q_stop;
            head        <= head_next;
            next_fetch  <= fetch_next;
            fetch_count <= count_next;
            phase       <= phase_next;
            if (job_fire) begin
                head_sel[job_queue] <= ~head_sel[job_queue];
                job_seq[job_queue*JSEQ_W +: JSEQ_W] <= job_seq[job_queue*JSEQ_W +: JSEQ_W] + 1'b1;
            end
        end
    end

    // Descriptor slots. A beat that lands for a dropped read only frees its slot.
    genvar d;
    generate
        for (d = 0; d < NUM_DSLOTS; d = d + 1) begin : g_dslot
            wire [DSLOT_W-1:0] slot_id  = d;
            wire               landing  = rdq_desc_valid && (rdq_desc_dslot == slot_id);
            wire               dropping = q_drop[slot_id[DSLOT_W-1:DSEL_W]];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    ds_busy[d] <= 1'b0;
                    ds_full[d] <= 1'b0;
                    ds_err[d]  <= 1'b0;
                    ds_drop[d] <= 1'b0;
                end else if (landing) begin
                    ds_busy[d] <= 1'b0;
                    ds_drop[d] <= 1'b0;
                    ds_err[d]  <= rdq_r_err;
                    ds_full[d] <= !ds_drop[d] && !dropping;
                end else begin
                    if (pick_load && (fetch_dslot == slot_id)) begin
                        ds_busy[d] <= 1'b1;
                    end
                    if (dropping) begin
                        ds_full[d] <= 1'b0;
                        if (ds_busy[d]) begin
                            ds_drop[d] <= 1'b1;
                        end
                    end else if (job_fire && (job_dslot == slot_id)) begin
                        ds_full[d] <= 1'b0;
                    end
                end
            end
        end
    endgenerate

    // Job slots, freed in order by completions
    genvar j;
    generate
        for (j = 0; j < NUM_JSLOTS; j = j + 1) begin : g_jslot
            wire [JSLOT_W-1:0] slot_id = j;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    job_busy[j] <= 1'b0;
                end else if (job_fire && (job_jslot == slot_id)) begin
                    job_busy[j] <= 1'b1;
                end else if (wr_cpl_valid && (wr_cpl_jslot == slot_id)) begin
                    job_busy[j] <= 1'b0;
                end
            end
        end
    endgenerate

    // ------------------------------------------------------------------
    // Validation and broadcast

    emp_dfetch_check u_check (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .advance               (advance),
        .valid_s1              (valid_s1),
        .jslot_s1              (jslot_s1),
        .domain_s1             (domain_s1),
        .index_s1              (index_s1),
        .phase_s1              (phase_s1),
        .err_s1                (err_s1),
        .oob_fault_s1          (oob_fault_s1),
        .ring_base_s1          (regs_q_ring_base[queue_s1*ADDR_W+:ADDR_W]),
        .cpl_base_s1           (regs_q_cpl_base[queue_s1*ADDR_W+:ADDR_W]),
        .desc_s1               (desc_s1),
        .regs_w_base           (regs_w_base),
        .regs_w_size           (regs_w_size),
        .regs_s_base           (regs_s_base),
        .regs_s_rows           (regs_s_rows),
        .regs_s_stride         (regs_s_stride),
        .regs_s_dim            (regs_s_dim),
        .regs_s_fmt            (regs_s_fmt),
        .regs_s_cacheable      (regs_s_cacheable),
        .regs_s_valid          (regs_s_valid),
        .regs_s_update         (regs_s_update),
        .regs_s_state          (regs_s_state),
        .dfetch_job_valid      (dfetch_job_valid),
        .dfetch_job_jslot      (dfetch_job_jslot),
        .dfetch_job_domain     (dfetch_job_domain),
        .dfetch_job_slot       (dfetch_job_slot),
        .dfetch_job_cacheable  (dfetch_job_cacheable),
        .dfetch_job_code       (dfetch_job_code),
        .dfetch_job_detail     (dfetch_job_detail),
        .dfetch_job_row_base   (dfetch_job_row_base),
        .dfetch_job_rows       (dfetch_job_rows),
        .dfetch_job_stride     (dfetch_job_stride),
        .dfetch_job_dim        (dfetch_job_dim),
        .dfetch_job_fmt        (dfetch_job_fmt),
        .dfetch_job_mode       (dfetch_job_mode),
        .dfetch_job_idx64      (dfetch_job_idx64),
        .dfetch_job_off64      (dfetch_job_off64),
        .dfetch_job_oob_fault  (dfetch_job_oob_fault),
        .dfetch_job_num_bags   (dfetch_job_num_bags),
        .dfetch_job_num_indices(dfetch_job_num_indices),
        .dfetch_job_index_addr (dfetch_job_index_addr),
        .dfetch_job_offset_addr(dfetch_job_offset_addr),
        .dfetch_job_weight_addr(dfetch_job_weight_addr),
        .dfetch_job_out_addr   (dfetch_job_out_addr),
        .dfetch_job_out_bf16   (dfetch_job_out_bf16),
        .dfetch_job_cookie     (dfetch_job_cookie),
        .dfetch_job_cpl_addr   (dfetch_job_cpl_addr),
        .dfetch_job_phase      (dfetch_job_phase),
        .dfetch_job_update     (dfetch_job_update),
        .dfetch_job_adagrad    (dfetch_job_adagrad),
        .dfetch_job_lr         (dfetch_job_lr),
        .dfetch_job_eps        (dfetch_job_eps)
    );

endmodule
