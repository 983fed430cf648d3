// Update unit: applies a bag's gradient to its rows with SGD or row-wise
// Adagrad. A GRAD item is stored in one of its domain's two gradient slots
// while its sum of squares is formed, and each UPD row waits in the row queue
// while the scalar pipeline forms its step. The lanes then update one line
// per cycle against the slot, and rows, FAULT and END leave in arrival order.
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

    // Row queue, one entry per line, and the item queues behind it
    localparam ROWQ_DEPTH = 128;
    localparam ROWQ_ADDR_W = 7;
    localparam ROWQ_CNT_W = 8;

    // Output queue, deep enough to cover the lanes at full rate
    localparam OUT_DEPTH = 16;
    localparam OUT_ADDR_W = 4;
    localparam OUT_CNT_W = 5;

    // Gradient slots, addressed {domain, slot, group}
    localparam GSLOT_ID_W = DOMAIN_W + 1;
    localparam NUM_GSLOTS = NUM_DOMAINS * UPD_GRAD_SLOTS;
    localparam GRAD_ADDR_W = GSLOT_ID_W + UPD_GROUP_W;
    localparam GRAD_DEPTH = NUM_GSLOTS * (MAX_DIM / UPD_LANES);

    localparam LANES_LAT = 7;
    localparam SIDE_DEPTH = LANES_LAT;
    localparam GROUP_SHIFT = 4;

    localparam JOB_W = 2 * FP_W;
    localparam REQ_W = 1 + GSLOT_ID_W + 4 * FP_W;
    localparam ITEM_W = 1 + RM_W;
    localparam STEP_ENTRY_W = 2 * FP_W;
    localparam OUT_W = LINE_BITS + RM_W + UPD_GROUP_W + 1 + FP_W;

    integer i;

    // Reset release
    reg running;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
        end else begin
            running <= 1'b1;
        end
    end

    // Input fields
    wire [KIND_W-1:0]      in_kind = deq_chunk_meta[RM_KIND_LSB+:KIND_W];
    wire [JSLOT_W-1:0]     in_jslot = deq_chunk_meta[RM_JSLOT_LSB+:JSLOT_W];
    wire [DOMAIN_W-1:0]    in_domain = deq_chunk_meta[RM_DOMAIN_LSB+:DOMAIN_W];
    wire [DIM_W-1:0]       in_dim = deq_chunk_meta[RM_DIM_LSB+:DIM_W];
    wire                   in_adagrad = deq_chunk_meta[RM_STATE_BIT];
    wire                   in_is_grad = (in_kind == KIND_GRAD);
    wire                   in_is_upd = (in_kind == KIND_UPD);
    wire                   in_is_marker = (in_kind == KIND_FAULT) || (in_kind == KIND_END);

    reg                    half_q;
    wire [UPD_GROUP_W-1:0] in_group = {deq_chunk_index, half_q};
    wire                   in_first = (in_group == {UPD_GROUP_W{1'b0}});

    // The upper half of a chunk holds elements only when the dimension
    // reaches past element 32 * index + 16
    wire [DIM_W-1:0]       upper_start = {1'b0, deq_chunk_index, 1'b1, {GROUP_SHIFT{1'b0}}};
    wire                   in_final_half = in_is_marker || half_q || (in_dim <= upper_start);
    wire                   in_last = in_is_marker || (deq_chunk_last && in_final_half);

    // Gradient slot bookkeeping
    reg  [NUM_DOMAINS-1:0] cur_gslot;
    reg  [ROWQ_CNT_W-1:0]  gslot_rows   [0:NUM_GSLOTS-1];
    reg  [NUM_GSLOTS-1:0]  gslot_ready;
    reg  [FP_W-1:0]        gslot_value  [0:NUM_GSLOTS-1];

    wire                   in_cur_gslot = cur_gslot[in_domain];
    wire [GSLOT_ID_W-1:0]  in_next_id = {in_domain, !in_cur_gslot};
    wire                   in_gslot = (in_is_grad && in_first) ? !in_cur_gslot : in_cur_gslot;

    // Sum of squares in progress, including a first line still in stage 1
    wire                   red_busy;
    wire [DOMAIN_W-1:0]    red_domain;
    reg                    s1_valid;
    reg                    s1_grad;
    reg                    s1_adagrad;
    reg  [DOMAIN_W-1:0]    s1_domain;
    wire                   s1_red_line = s1_valid && s1_grad && s1_adagrad;
    wire                   red_pending = red_busy || s1_red_line;
    wire [DOMAIN_W-1:0]    pending_domain = red_busy ? red_domain : s1_domain;

    // A GRAD starts once its slot has no rows left, and waits while the
    // squares are busy with another Adagrad gradient or its own domain
    wire                   grad_start_ok = (gslot_rows[in_next_id] == {ROWQ_CNT_W{1'b0}}) &&
                                           !(red_pending && (in_adagrad || pending_domain == in_domain));

    reg  [ROWQ_CNT_W-1:0]  rowq_reserved;
    wire                   rowq_room = (rowq_reserved != ROWQ_DEPTH[ROWQ_CNT_W-1:0]);

    wire                   in_ok = in_is_grad ? (!in_first || grad_start_ok) :
                                   (in_is_upd || in_is_marker) ? rowq_room : 1'b1;
    wire                   in_take = deq_uchunk_valid && running && in_ok;
    wire                   in_queued = in_take && (in_is_upd || in_is_marker);

    assign upd_chunk_ready = in_take && in_final_half;

    // Learning rate and epsilon per job slot
    wire [JOB_W-1:0] job_rdata;

    emp_ram_1r1w #(
        .WIDTH (JOB_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_jobs (
        .clk  (clk),
        .re   (in_take),
        .raddr(in_jslot),
        .rdata(job_rdata),
        .we   (dfetch_job_valid && idx_job_ready),
        .waddr(dfetch_job_jslot),
        .wdata({dfetch_job_eps, dfetch_job_lr})
    );

    // Stage 1
    reg                   s1_upd;
    reg                   s1_marker;
    reg [LINE_BITS-1:0]   s1_line;
    reg [UPD_GROUP_W-1:0] s1_group;
    reg                   s1_first;
    reg                   s1_last;
    reg                   s1_gslot;
    reg [DIM_W-1:0]       s1_dim;
    reg [RM_W-1:0]        s1_meta;
    reg [FP_W-1:0]        s1_state;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid <= 1'b0;
            half_q   <= 1'b0;
        end else begin
            s1_valid <= in_take;
            if (in_take) begin
                half_q <= !in_final_half;
            end
        end
    end

    always @(posedge clk) begin
        if (in_take) begin
            s1_grad    <= in_is_grad;
            s1_upd     <= in_is_upd;
            s1_marker  <= in_is_marker;
            s1_line    <= half_q ? deq_chunk_data[CHUNK_W-1:LINE_BITS] : deq_chunk_data[LINE_BITS-1:0];
            s1_group   <= in_group;
            s1_first   <= in_first;
            s1_last    <= in_last;
            s1_domain  <= in_domain;
            s1_gslot   <= in_gslot;
            s1_adagrad <= in_adagrad;
            s1_dim     <= in_dim;
            s1_meta    <= deq_chunk_meta;
            s1_state   <= deq_chunk_state;
        end
    end

    wire [GSLOT_ID_W-1:0] s1_gslot_id = {s1_domain, s1_gslot};
    wire                  s1_row_line = s1_valid && (s1_upd || s1_marker);
    wire                  s1_new_row = s1_valid && s1_upd && s1_first;
    wire                  s1_new_item = s1_new_row || (s1_valid && s1_marker);
    wire [FP_W-1:0]       s1_lr = job_rdata[FP_W-1:0];
    wire [FP_W-1:0]       s1_eps = job_rdata[JOB_W-1:FP_W];
    wire [FP_W-1:0]       s1_scale = s1_meta[RM_WEIGHT_LSB+:FP_W];

    // Gradient slots
    wire                   lane_issue;
    wire                   lane_grad_read;
    wire [GRAD_ADDR_W-1:0] lane_grad_addr;
    wire [LINE_BITS-1:0]   grad_rdata;

    emp_ram_1r1w #(
        .WIDTH (LINE_BITS),
        .DEPTH (GRAD_DEPTH),
        .ADDR_W(GRAD_ADDR_W)
    ) u_grad (
        .clk  (clk),
        .re   (lane_grad_read),
        .raddr(lane_grad_addr),
        .rdata(grad_rdata),
        .we   (s1_valid && s1_grad),
        .waddr({s1_gslot_id, s1_group}),
        .wdata(s1_line)
    );

    // Sum of squares and G
    wire                  g_valid;
    wire [DOMAIN_W-1:0]   g_domain;
    wire                  g_gslot;
    wire [FP_W-1:0]       g_value;

    emp_upd_grad u_sumsq (
        .clk        (clk),
        .rst_n      (rst_n),
        .line_valid (s1_red_line),
        .line_data  (s1_line),
        .line_group (s1_group),
        .line_first (s1_first),
        .line_last  (s1_last),
        .line_dim   (s1_dim),
        .line_domain(s1_domain),
        .line_gslot (s1_gslot),
        .busy       (red_busy),
        .busy_domain(red_domain),
        .g_valid    (g_valid),
        .g_domain   (g_domain),
        .g_gslot    (g_gslot),
        .g_value    (g_value)
    );

    always @(posedge clk) begin
        if (g_valid) begin
            gslot_value[{g_domain, g_gslot}] <= g_value;
        end
    end

    // Row queue lines
    reg  [ROWQ_ADDR_W-1:0] rowq_wr_ptr;
    reg  [ROWQ_ADDR_W-1:0] rowq_rd_ptr;
    reg  [ROWQ_CNT_W-1:0]  rowq_written;
    wire [LINE_BITS-1:0]   rowq_rdata;

    emp_ram_1r1w #(
        .WIDTH (LINE_BITS),
        .DEPTH (ROWQ_DEPTH),
        .ADDR_W(ROWQ_ADDR_W)
    ) u_rowq (
        .clk  (clk),
        .re   (lane_issue),
        .raddr(rowq_rd_ptr),
        .rdata(rowq_rdata),
        .we   (s1_row_line),
        .waddr(rowq_wr_ptr),
        .wdata(s1_upd ? s1_line : {LINE_BITS{1'b0}})
    );

    // Step requests
    wire                  req_valid;
    wire                  req_pop;
    wire [REQ_W-1:0]      req_data;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ROWQ_CNT_W-1:0] req_count;
    /* verilator lint_on UNUSEDSIGNAL */

    emp_upd_fifo #(
        .WIDTH (REQ_W),
        .DEPTH (ROWQ_DEPTH),
        .ADDR_W(ROWQ_ADDR_W),
        .CNT_W (ROWQ_CNT_W)
    ) u_requests (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (s1_new_row),
        .in_data  ({s1_adagrad, s1_gslot_id, s1_eps, s1_lr, s1_state, s1_scale}),
        .out_valid(req_valid),
        .out_ready(req_pop),
        .out_data (req_data),
        .count    (req_count)
    );

    wire [FP_W-1:0]       req_scale = req_data[FP_W-1:0];
    wire [FP_W-1:0]       req_state = req_data[2*FP_W-1:FP_W];
    wire [FP_W-1:0]       req_lr = req_data[3*FP_W-1:2*FP_W];
    wire [FP_W-1:0]       req_eps = req_data[4*FP_W-1:3*FP_W];
    wire [GSLOT_ID_W-1:0] req_gslot_id = req_data[4*FP_W+:GSLOT_ID_W];
    wire                  req_adagrad = req_data[REQ_W-1];

    // An Adagrad row waits for its bag's G
    assign req_pop = req_valid && (!req_adagrad || gslot_ready[req_gslot_id]);

    // Scalar step pipeline
    wire            scalar_valid;
    wire [FP_W-1:0] scalar_step;
    wire [FP_W-1:0] scalar_state;

    emp_upd_scalar u_scalar (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (req_pop),
        .in_scale  (req_scale),
        .in_lr     (req_lr),
        .in_eps    (req_eps),
        .in_grad   (gslot_value[req_gslot_id]),
        .in_state  (req_state),
        .in_adagrad(req_adagrad),
        .out_valid (scalar_valid),
        .out_step  (scalar_step),
        .out_state (scalar_state)
    );

    // Steps, one per row in the row queue
    wire                    step_valid;
    wire                    step_pop;
    wire [STEP_ENTRY_W-1:0] step_data;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ROWQ_CNT_W-1:0]   step_count;
    /* verilator lint_on UNUSEDSIGNAL */

    emp_upd_fifo #(
        .WIDTH (STEP_ENTRY_W),
        .DEPTH (ROWQ_DEPTH),
        .ADDR_W(ROWQ_ADDR_W),
        .CNT_W (ROWQ_CNT_W)
    ) u_steps (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (scalar_valid),
        .in_data  ({scalar_state, scalar_step}),
        .out_valid(step_valid),
        .out_ready(step_pop),
        .out_data (step_data),
        .count    (step_count)
    );

    // Items in arrival order
    wire                  item_valid;
    wire                  item_pop;
    wire [ITEM_W-1:0]     item_data;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ROWQ_CNT_W-1:0] item_count;
    /* verilator lint_on UNUSEDSIGNAL */

    emp_upd_fifo #(
        .WIDTH (ITEM_W),
        .DEPTH (ROWQ_DEPTH),
        .ADDR_W(ROWQ_ADDR_W),
        .CNT_W (ROWQ_CNT_W)
    ) u_items (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (s1_new_item),
        .in_data  ({s1_gslot, s1_meta}),
        .out_valid(item_valid),
        .out_ready(item_pop),
        .out_data (item_data),
        .count    (item_count)
    );

    wire [RM_W-1:0]        item_meta = item_data[RM_W-1:0];
    wire                   item_gslot = item_data[ITEM_W-1];
    wire                   item_upd = (item_meta[RM_KIND_LSB+:KIND_W] == KIND_UPD);
    wire [DOMAIN_W-1:0]    item_domain = item_meta[RM_DOMAIN_LSB+:DOMAIN_W];
    // Only the group part of dim - 1 counts, and dim is at most 512
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DIM_W-1:0]       item_dim_less = item_meta[RM_DIM_LSB+:DIM_W] - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [UPD_GROUP_W-1:0] item_last_group = item_upd ? item_dim_less[GROUP_SHIFT+:UPD_GROUP_W] :
                                                        {UPD_GROUP_W{1'b0}};

    // Lane issue
    reg  [UPD_GROUP_W-1:0] lane_group;
    reg  [FP_W-1:0]        row_step;
    reg  [FP_W-1:0]        row_state;
    reg  [OUT_CNT_W-1:0]   lanes_busy;
    wire [OUT_CNT_W-1:0]   out_count;

    wire                   lane_first = (lane_group == {UPD_GROUP_W{1'b0}});
    wire                   lane_last = (lane_group == item_last_group);
    wire                   need_step = item_upd && lane_first;
    wire                   out_room = ({1'b0, out_count} + {1'b0, lanes_busy}) < OUT_DEPTH[OUT_CNT_W:0];

    assign lane_issue     = item_valid && (rowq_written != {ROWQ_CNT_W{1'b0}}) && (!need_step || step_valid) &&
                            out_room;
    assign lane_grad_read = lane_issue && item_upd;
    assign lane_grad_addr = {item_domain, item_gslot, lane_group};
    assign item_pop       = lane_issue && lane_last;
    assign step_pop       = lane_issue && need_step;

    wire [FP_W-1:0] lane_step = need_step ? step_data[FP_W-1:0] : row_step;
    wire [FP_W-1:0] lane_state = need_step ? step_data[STEP_ENTRY_W-1:FP_W] : row_state;
    wire            out_push;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lane_group    <= {UPD_GROUP_W{1'b0}};
            rowq_wr_ptr   <= {ROWQ_ADDR_W{1'b0}};
            rowq_rd_ptr   <= {ROWQ_ADDR_W{1'b0}};
            rowq_written  <= {ROWQ_CNT_W{1'b0}};
            rowq_reserved <= {ROWQ_CNT_W{1'b0}};
            lanes_busy    <= {OUT_CNT_W{1'b0}};
        end else begin
            if (lane_issue) begin
                lane_group  <= lane_last ? {UPD_GROUP_W{1'b0}} : lane_group + 1'b1;
                rowq_rd_ptr <= rowq_rd_ptr + 1'b1;
            end
            if (s1_row_line) begin
                rowq_wr_ptr <= rowq_wr_ptr + 1'b1;
            end
            rowq_written  <= rowq_written + {{(ROWQ_CNT_W - 1) {1'b0}}, s1_row_line} -
                             {{(ROWQ_CNT_W - 1) {1'b0}}, lane_issue};
            rowq_reserved <= rowq_reserved + {{(ROWQ_CNT_W - 1) {1'b0}}, in_queued} -
                             {{(ROWQ_CNT_W - 1) {1'b0}}, lane_issue};
            lanes_busy    <= lanes_busy + {{(OUT_CNT_W - 1) {1'b0}}, lane_issue} -
                             {{(OUT_CNT_W - 1) {1'b0}}, out_push};
        end
    end

    always @(posedge clk) begin
        if (step_pop) begin
            row_step  <= step_data[FP_W-1:0];
            row_state <= step_data[STEP_ENTRY_W-1:FP_W];
        end
    end

    // Slot rows, G and the slot pointer per domain
    wire [GSLOT_ID_W-1:0] in_cur_id = {in_domain, in_cur_gslot};
    wire [GSLOT_ID_W-1:0] lane_id = {item_domain, item_gslot};
    wire                  row_enters = in_take && in_is_upd && in_first;
    wire                  row_leaves = lane_issue && item_upd && lane_last;
    wire                  grad_starts = in_take && in_is_grad && in_first;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cur_gslot   <= {NUM_DOMAINS{1'b0}};
            gslot_ready <= {NUM_GSLOTS{1'b0}};
            for (i = 0; i < NUM_GSLOTS; i = i + 1) begin
                gslot_rows[i] <= {ROWQ_CNT_W{1'b0}};
            end
        end else begin
            if (grad_starts) begin
                cur_gslot[in_domain]    <= !in_cur_gslot;
                gslot_ready[in_next_id] <= 1'b0;
            end
            if (g_valid) begin
                gslot_ready[{g_domain, g_gslot}] <= 1'b1;
            end
            for (i = 0; i < NUM_GSLOTS; i = i + 1) begin
                gslot_rows[i] <= gslot_rows[i] +
                    {{(ROWQ_CNT_W - 1) {1'b0}}, row_enters && (in_cur_id == i[GSLOT_ID_W-1:0])} -
                    {{(ROWQ_CNT_W - 1) {1'b0}}, row_leaves && (lane_id == i[GSLOT_ID_W-1:0])};
            end
        end
    end

    // Lane stage 1: row and gradient lines arrive from the RAMs
    reg                   l1_valid;
    reg [FP_W-1:0]        l1_step;
    reg [FP_W-1:0]        l1_state;
    reg [RM_W-1:0]        l1_meta;
    reg [UPD_GROUP_W-1:0] l1_group;
    reg                   l1_last;
    reg                   l1_upd;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            l1_valid <= 1'b0;
        end else begin
            l1_valid <= lane_issue;
        end
    end

    always @(posedge clk) begin
        if (lane_issue) begin
            l1_step  <= lane_step;
            l1_state <= lane_state;
            l1_meta  <= item_meta;
            l1_group <= lane_group;
            l1_last  <= lane_last;
            l1_upd   <= item_upd;
        end
    end

    wire                 lanes_valid;
    wire [LINE_BITS-1:0] lanes_row;

    emp_upd_lanes u_lanes (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (l1_valid),
        .in_step  (l1_step),
        .in_grad  (grad_rdata),
        .in_row   (rowq_rdata),
        .out_valid(lanes_valid),
        .out_row  (lanes_row)
    );

    // Item fields ride beside the lanes
    reg [RM_W-1:0]        side_meta [0:SIDE_DEPTH-1];
    reg [UPD_GROUP_W-1:0] side_group[0:SIDE_DEPTH-1];
    reg [SIDE_DEPTH-1:0]  side_last;
    reg [SIDE_DEPTH-1:0]  side_upd;
    reg [FP_W-1:0]        side_state[0:SIDE_DEPTH-1];

    always @(posedge clk) begin
        side_meta[0]  <= l1_meta;
        side_group[0] <= l1_group;
        side_last[0]  <= l1_last;
        side_upd[0]   <= l1_upd;
        side_state[0] <= l1_state;
        for (i = 1; i < SIDE_DEPTH; i = i + 1) begin
            side_meta[i]  <= side_meta[i-1];
            side_group[i] <= side_group[i-1];
            side_last[i]  <= side_last[i-1];
            side_upd[i]   <= side_upd[i-1];
            side_state[i] <= side_state[i-1];
        end
    end

    wire [RM_W-1:0]        done_meta = side_meta[SIDE_DEPTH-1];
    wire [UPD_GROUP_W-1:0] done_group = side_group[SIDE_DEPTH-1];
    wire                   done_upd = side_upd[SIDE_DEPTH-1];
    wire [DIM_W-1:0]       done_dim = done_meta[RM_DIM_LSB+:DIM_W];
    wire                   done_adagrad = done_meta[RM_STATE_BIT];

    // Lanes past the dimension and marker data go out as zero
    reg [LINE_BITS-1:0] done_data;

    always @(*) begin
        for (i = 0; i < UPD_LANES; i = i + 1) begin
            done_data[i*FP_W+:FP_W] = (done_upd && ({1'b0, done_group, i[GROUP_SHIFT-1:0]} < done_dim)) ?
                                      lanes_row[i*FP_W+:FP_W] : {FP_W{1'b0}};
        end
    end

    wire [FP_W-1:0] done_state = (done_upd && done_adagrad) ? side_state[SIDE_DEPTH-1] : {FP_W{1'b0}};

    assign out_push = lanes_valid;

    // Output queue
    wire [OUT_W-1:0] out_data;

    emp_upd_fifo #(
        .WIDTH (OUT_W),
        .DEPTH (OUT_DEPTH),
        .ADDR_W(OUT_ADDR_W),
        .CNT_W (OUT_CNT_W)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push),
        .in_data  ({done_state, side_last[SIDE_DEPTH-1], done_group, done_meta, done_data}),
        .out_valid(upd_out_valid),
        .out_ready(wr_upd_ready),
        .out_data (out_data),
        .count    (out_count)
    );

    assign upd_out_data  = out_data[LINE_BITS-1:0];
    assign upd_out_meta  = out_data[LINE_BITS+:RM_W];
    assign upd_out_index = out_data[LINE_BITS+RM_W+:UPD_GROUP_W];
    assign upd_out_last  = out_data[LINE_BITS+RM_W+UPD_GROUP_W];
    assign upd_out_state = out_data[OUT_W-1:OUT_W-FP_W];

endmodule
