// Read scheduler. Each cycle it grants at most one request, a control read
// (descriptor or array) to emp_rdq or a row stream item to emp_rob, and charges
// its tags, lines and bytes in the same cycle. Domains share rows by deficit
// round robin in bytes, with the turn holder claiming the shared pool when it is
// short, and a domain's queues take turns at bag boundaries. Grants are
// registered in a second stage that only drives the outputs.
module emp_sched (
    clk,
    rst_n,
    regs_q_domain,
    regs_d_weight,
    regs_d_tag_rsv,
    regs_d_tag_max,
    regs_d_line_rsv,
    regs_d_line_max,
    dfetch_rd_valid,
    sched_dfetch_rd_ready,
    dfetch_rd_queue,
    dfetch_rd_domain,
    dfetch_rd_addr,
    dfetch_rd_dslot,
    sched_dfetch_room,
    idx_rd_valid,
    sched_idx_rd_ready,
    idx_rd_queue,
    idx_rd_domain,
    idx_rd_addr,
    idx_rd_beats,
    idx_rd_sline,
    sched_idx_room,
    idx_row_valid,
    idx_row_meta,
    idx_row_addr,
    idx_row_split,
    sched_row_pop,
    sched_ctl_valid,
    rdq_ctl_ready,
    sched_ctl_domain,
    sched_ctl_addr,
    sched_ctl_beats,
    sched_ctl_dest,
    sched_ctl_dest_id,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_addr,
    sched_row_split,
    rdq_tag_free_valid,
    rdq_tag_free_domain,
    cache_tag_free_valid,
    cache_tag_free_domain,
    rob_line_free_valid,
    rob_line_free_domain
);

`include "emp_defs.vh"

    input  wire                              clk;
    input  wire                              rst_n;

    // Configuration
    input  wire [NUM_QUEUES*DOMAIN_W-1:0]    regs_q_domain;
    input  wire [NUM_DOMAINS*WEIGHT_W-1:0]   regs_d_weight;
    input  wire [NUM_DOMAINS*TAG_CNT_W-1:0]  regs_d_tag_rsv;
    input  wire [NUM_DOMAINS*TAG_CNT_W-1:0]  regs_d_tag_max;
    input  wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_rsv;
    input  wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_max;

    // Descriptor reads
    input  wire                              dfetch_rd_valid;
    output wire                              sched_dfetch_rd_ready;
    input  wire [QUEUE_W-1:0]                dfetch_rd_queue;
    input  wire [DOMAIN_W-1:0]               dfetch_rd_domain;
    input  wire [ADDR_W-1:0]                 dfetch_rd_addr;
    input  wire [DSLOT_W-1:0]                dfetch_rd_dslot;
    output wire [NUM_DOMAINS-1:0]            sched_dfetch_room;

    // Array reads
    input  wire                              idx_rd_valid;
    output wire                              sched_idx_rd_ready;
    input  wire [QUEUE_W-1:0]                idx_rd_queue;
    input  wire [DOMAIN_W-1:0]               idx_rd_domain;
    input  wire [ADDR_W-1:0]                 idx_rd_addr;
    input  wire [CTL_BEATS_W-1:0]            idx_rd_beats;
    input  wire [STAGE_ID_W-1:0]             idx_rd_sline;
    output wire [NUM_DOMAINS-1:0]            sched_idx_room;

    // Row stream heads
    input  wire [NUM_QUEUES-1:0]             idx_row_valid;
    input  wire [NUM_QUEUES*RM_W-1:0]        idx_row_meta;
    input  wire [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr;
    input  wire [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    output wire [NUM_QUEUES-1:0]             sched_row_pop;

    // Control read grants
    output reg                               sched_ctl_valid;
    input  wire                              rdq_ctl_ready;
    output reg  [DOMAIN_W-1:0]               sched_ctl_domain;
    output reg  [ADDR_W-1:0]                 sched_ctl_addr;
    output reg  [CTL_BEATS_W-1:0]            sched_ctl_beats;
    output reg  [DEST_W-1:0]                 sched_ctl_dest;
    output reg  [STAGE_ID_W-1:0]             sched_ctl_dest_id;

    // Row grants
    output reg                               sched_row_valid;
    input  wire                              rob_row_ready;
    output reg  [RM_W-1:0]                   sched_row_meta;
    output reg  [ADDR_W-1:0]                 sched_row_addr;
    output reg  [ROW_LINES_W-1:0]            sched_row_split;

    // Resource returns
    input  wire                              rdq_tag_free_valid;
    input  wire [DOMAIN_W-1:0]               rdq_tag_free_domain;
    input  wire                              cache_tag_free_valid;
    input  wire [DOMAIN_W-1:0]               cache_tag_free_domain;
    input  wire                              rob_line_free_valid;
    input  wire [DOMAIN_W-1:0]               rob_line_free_domain;

    localparam NEED_W   = ROW_LINES_W;
    localparam BYTES_W  = ROW_LINES_W + LINE_OFS_W;
    localparam DEF_SW   = DEFICIT_W + 2;
    localparam QUANT_W  = WEIGHT_W + 12;
    localparam LADDR_W  = ADDR_W - LINE_OFS_W;
    localparam [1:0] CTL_STREAK_MAX = 2'd2;
    localparam [DEF_SW-1:0] DEF_FLOOR = {2'b11, {DEFICIT_W{1'b0}}};
    localparam [QUANT_W-1:0] QUANTUM = QUANTUM_BYTES;
    localparam [NEED_W-1:0] ONE_LINE = 1;
    localparam [DOMAIN_W-1:0] LAST_DOMAIN = {DOMAIN_W{1'b1}};
    localparam [NEED_W-1:0] ONE_TAG  = 1;
    localparam [NEED_W-1:0] TWO_TAGS = 2;

    // Queue membership per domain, registered from the queue registers
    wire [NUM_QUEUES-1:0] member [0:NUM_DOMAINS-1];

    genvar gm;
    generate
        for (gm = 0; gm < NUM_DOMAINS; gm = gm + 1) begin : g_member
            localparam [DOMAIN_W-1:0] DOMAIN_ID = gm;

            reg [NUM_QUEUES-1:0] in_domain;
            reg [NUM_QUEUES-1:0] member_q;
            integer              n;

            always @(*) begin
                for (n = 0; n < NUM_QUEUES; n = n + 1) begin
                    in_domain[n] = (regs_q_domain[n*DOMAIN_W+:DOMAIN_W] == DOMAIN_ID);
                end
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    member_q <= {NUM_QUEUES{1'b0}};
                end else begin
                    member_q <= in_domain;
                end
            end

            assign member[gm] = member_q;
        end
    endgenerate

    // Per-queue head decode
    wire [NUM_QUEUES*NEED_W-1:0]  queue_lines;
    wire [NUM_QUEUES*NEED_W-1:0]  queue_tags;
    wire [NUM_QUEUES*BYTES_W-1:0] queue_bytes;
    wire [NUM_QUEUES-1:0]         queue_cont;

    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            wire [RM_W-1:0]        meta = idx_row_meta[q*RM_W+:RM_W];
            wire [KIND_W-1:0]      kind = meta[RM_KIND_LSB+:KIND_W];
            wire [ROW_LINES_W-1:0] nlines = meta[RM_NLINES_LSB+:ROW_LINES_W];
            wire [ROW_LINES_W-1:0] split = idx_row_split[q*ROW_LINES_W+:ROW_LINES_W];
            wire                   is_row = (kind == KIND_ROW);
            wire                   in_bag = is_row || (kind == KIND_ZERO);
            wire [NEED_W-1:0]      burst_tags = (split < nlines) ? TWO_TAGS : ONE_TAG;

            // A cacheable row looks up every line on its own tag
            assign queue_lines[q*NEED_W+:NEED_W] = is_row ? nlines : ONE_LINE;
            assign queue_tags[q*NEED_W+:NEED_W] = !is_row ? {NEED_W{1'b0}} :
                                                  meta[RM_CACHE_BIT] ? nlines : burst_tags;
            assign queue_bytes[q*BYTES_W+:BYTES_W] = {queue_lines[q*NEED_W+:NEED_W], {LINE_OFS_W{1'b0}}};
            assign queue_cont[q] = in_bag && !meta[RM_LAST_BIT];
        end
    endgenerate

    // Bag turn and queue choice per domain
    wire [NUM_DOMAINS-1:0]         hold_valid;
    wire [QUEUE_W-1:0]             hold_queue [0:NUM_DOMAINS-1];
    wire [NUM_DOMAINS*NUM_QUEUES-1:0] dom_pick;
    wire [NUM_DOMAINS-1:0]         dom_any;
    wire [NUM_DOMAINS*NEED_W-1:0]  dom_lines;
    wire [NUM_DOMAINS*NEED_W-1:0]  dom_tags;
    wire [NUM_DOMAINS*BYTES_W-1:0] dom_bytes;
    wire [NUM_DOMAINS*QUEUE_W-1:0] dom_queue;
    wire [NUM_DOMAINS-1:0]         dom_cont;
    wire [NUM_DOMAINS-1:0]         grant_row_dom;
    wire                           grant_row;
    wire                           grant_ctl;

    genvar gd;
    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_dom
            wire [NUM_QUEUES-1:0] holder = {{(NUM_QUEUES-1){1'b0}}, 1'b1} << hold_queue[gd];
            wire [NUM_QUEUES-1:0] allowed = hold_valid[gd] ? holder : {NUM_QUEUES{1'b1}};
            wire [NUM_QUEUES-1:0] request = idx_row_valid & member[gd] & allowed;
            wire [NUM_QUEUES-1:0] pick;
            reg  [NEED_W-1:0]     lines;
            reg  [NEED_W-1:0]     tags;
            reg  [BYTES_W-1:0]    bytes;
            reg  [QUEUE_W-1:0]    index;
            reg                   cont;
            integer               k;

            emp_rr_arb #(
                .N(NUM_QUEUES)
            ) u_queue_arb (
                .clk     (clk),
                .rst_n   (rst_n),
                .req     (request),
                .advance (grant_row_dom[gd]),
                .grant   (pick),
                .any     (dom_any[gd])
            );

            always @(*) begin
                lines = {NEED_W{1'b0}};
                tags  = {NEED_W{1'b0}};
                bytes = {BYTES_W{1'b0}};
                index = {QUEUE_W{1'b0}};
                cont  = 1'b0;
                for (k = 0; k < NUM_QUEUES; k = k + 1) begin
                    if (pick[k]) begin
                        lines = lines | queue_lines[k*NEED_W+:NEED_W];
                        tags  = tags | queue_tags[k*NEED_W+:NEED_W];
                        bytes = bytes | queue_bytes[k*BYTES_W+:BYTES_W];
                        index = index | k[QUEUE_W-1:0];
                        cont  = cont | queue_cont[k];
                    end
                end
            end

            assign dom_pick[gd*NUM_QUEUES+:NUM_QUEUES] = pick;
            assign dom_lines[gd*NEED_W+:NEED_W]        = lines;
            assign dom_tags[gd*NEED_W+:NEED_W]         = tags;
            assign dom_bytes[gd*BYTES_W+:BYTES_W]      = bytes;
            assign dom_queue[gd*QUEUE_W+:QUEUE_W]      = index;
            assign dom_cont[gd]                        = cont;
        end
    endgenerate

    // Tag and line accounting
    wire [NUM_DOMAINS-1:0] grant_ctl_dom;
    wire [NUM_DOMAINS-1:0] line_in_max;
    wire [NUM_DOMAINS-1:0] line_fit_all;
    wire [NUM_DOMAINS-1:0] line_fit_rsv;
    wire [NUM_DOMAINS-1:0] tag_in_max;
    wire [NUM_DOMAINS-1:0] tag_fit_all;
    wire [NUM_DOMAINS-1:0] tag_fit_rsv;
    wire [NUM_DOMAINS-1:0] ctl_fit_all;
    wire [NUM_DOMAINS-1:0] ctl_fit_rsv;
    wire [NUM_DOMAINS-1:0] line_ctl_all;
    wire [NUM_DOMAINS-1:0] line_ctl_rsv;

    emp_sched_acct #(
        .CNT_W   (LINE_CNT_W),
        .TOTAL   (ROB_LINES),
        .CTL_NEED(0),
        .DOMAINS (NUM_DOMAINS),
        .DOMAIN_W(DOMAIN_W),
        .NEED_W  (NEED_W)
    ) u_line_acct (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg_rsv     (regs_d_line_rsv),
        .cfg_max     (regs_d_line_max),
        .free_valid  (rob_line_free_valid),
        .free_domain (rob_line_free_domain),
        .free2_valid (1'b0),
        .free2_domain({DOMAIN_W{1'b0}}),
        .row_need    (dom_lines),
        .grant_row   (grant_row_dom),
        .grant_ctl   (grant_ctl_dom),
        .row_in_max  (line_in_max),
        .row_fit_all (line_fit_all),
        .row_fit_rsv (line_fit_rsv),
        .ctl_fit_all (line_ctl_all),
        .ctl_fit_rsv (line_ctl_rsv)
    );

    emp_sched_acct #(
        .CNT_W   (TAG_CNT_W),
        .TOTAL   (NUM_TAGS),
        .CTL_NEED(1),
        .DOMAINS (NUM_DOMAINS),
        .DOMAIN_W(DOMAIN_W),
        .NEED_W  (NEED_W)
    ) u_tag_acct (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg_rsv     (regs_d_tag_rsv),
        .cfg_max     (regs_d_tag_max),
        .free_valid  (rdq_tag_free_valid),
        .free_domain (rdq_tag_free_domain),
        .free2_valid (cache_tag_free_valid),
        .free2_domain(cache_tag_free_domain),
        .row_need    (dom_tags),
        .grant_row   (grant_row_dom),
        .grant_ctl   (grant_ctl_dom),
        .row_in_max  (tag_in_max),
        .row_fit_all (tag_fit_all),
        .row_fit_rsv (tag_fit_rsv),
        .ctl_fit_all (ctl_fit_all),
        .ctl_fit_rsv (ctl_fit_rsv)
    );

    wire [NUM_DOMAINS-1:0] row_in_max  = line_in_max & tag_in_max;
    wire [NUM_DOMAINS-1:0] row_fit_all = line_fit_all & tag_fit_all;
    wire [NUM_DOMAINS-1:0] row_fit_rsv = line_fit_rsv & tag_fit_rsv;

    // Deficits
    wire signed [DEF_SW-1:0] deficit [0:NUM_DOMAINS-1];
    wire [NUM_DOMAINS-1:0]  deficit_ok;

    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_def
            wire signed [DEF_SW-1:0] need = $signed({{(DEF_SW-BYTES_W){1'b0}},
                                                     dom_bytes[gd*BYTES_W+:BYTES_W]});
            assign deficit_ok[gd] = (deficit[gd] >= need);
        end
    endgenerate

    // Domain turn
    reg                    turn_valid;
    reg  [DOMAIN_W-1:0]    turn_domain;
    wire [NUM_DOMAINS-1:0] turn_onehot = turn_valid ?
                                         ({{(NUM_DOMAINS-1){1'b0}}, 1'b1} << turn_domain) :
                                         {NUM_DOMAINS{1'b0}};
    wire [NUM_DOMAINS-1:0] dom_ready = dom_any & row_in_max;
    wire                   turn_ok = |(turn_onehot & dom_ready & deficit_ok);
    wire                   turn_fit = turn_ok && |(turn_onehot & row_fit_all);
    wire                   claim = turn_ok && !turn_fit;
    wire                   turn_pass = !turn_ok;
    wire                   turn_drop = |(turn_onehot & ~dom_ready);

    // Next turn: first ready domain after the holder, the holder itself last
    wire [NUM_DOMAINS-1:0] above_turn = ~(({{(NUM_DOMAINS-1){1'b0}}, 1'b1} << (turn_domain + 1'b1)) -
                                          1'b1);
    wire [NUM_DOMAINS-1:0] after_mask = (turn_domain == LAST_DOMAIN) ? {NUM_DOMAINS{1'b0}} :
                                        above_turn;
    wire [NUM_DOMAINS-1:0] ready_after = dom_ready & after_mask;
    wire [NUM_DOMAINS-1:0] next_turn = (|ready_after) ? (ready_after & (~ready_after + 1'b1)) :
                                       (dom_ready & (~dom_ready + 1'b1));
    reg  [DOMAIN_W-1:0]    next_turn_index;
    integer                t;

    always @(*) begin
        next_turn_index = {DOMAIN_W{1'b0}};
        for (t = 0; t < NUM_DOMAINS; t = t + 1) begin
            if (next_turn[t]) begin
                next_turn_index = next_turn_index | t[DOMAIN_W-1:0];
            end
        end
    end

    // Rows outside the turn may only use their own reservations
    wire [NUM_DOMAINS-1:0] spare_req = dom_any & row_fit_rsv & ~turn_onehot;
    wire [NUM_DOMAINS-1:0] spare_pick;
    wire                   spare_any;

    emp_rr_arb #(
        .N(NUM_DOMAINS)
    ) u_spare_arb (
        .clk     (clk),
        .rst_n   (rst_n),
        .req     (spare_req),
        .advance (grant_row && !turn_fit),
        .grant   (spare_pick),
        .any     (spare_any)
    );

    // Control reads wait in a small FIFO per source and domain. They take
    // priority over rows for two grants after each row grant, so neither class
    // starves the other and a burst of small control reads drains quickly.
    // Each takes one tag of its domain and is charged 64 bytes a beat, and
    // while a turn holder claims the pool they may only use their domain's own
    // tag reservation.
    reg  [1:0]             ctl_streak;
    wire                   ctl_free = !sched_ctl_valid || rdq_ctl_ready;
    wire                   row_free = !sched_row_valid || rob_row_ready;
    wire [NUM_DOMAINS-1:0] ctl_fit = claim ? ctl_fit_rsv : ctl_fit_all;
    wire                   ctl_any;
    wire [NUM_DOMAINS-1:0] ctl_dom_pick;
    wire [DOMAIN_W-1:0]    ctl_domain;
    wire                   ctl_is_idx;
    wire [CTL_BEATS_W-1:0] ctl_beats;
    wire [LADDR_W-1:0]     ctl_laddr;
    wire [STAGE_ID_W-1:0]  ctl_dest_id;

    emp_sched_ctl u_ctl (
        .clk                  (clk),
        .rst_n                (rst_n),
        .dfetch_rd_valid      (dfetch_rd_valid),
        .sched_dfetch_rd_ready(sched_dfetch_rd_ready),
        .dfetch_rd_domain     (dfetch_rd_domain),
        .dfetch_rd_addr       (dfetch_rd_addr),
        .dfetch_rd_dslot      (dfetch_rd_dslot),
        .sched_dfetch_room    (sched_dfetch_room),
        .idx_rd_valid         (idx_rd_valid),
        .sched_idx_rd_ready   (sched_idx_rd_ready),
        .idx_rd_domain        (idx_rd_domain),
        .idx_rd_addr          (idx_rd_addr),
        .idx_rd_beats         (idx_rd_beats),
        .idx_rd_sline         (idx_rd_sline),
        .sched_idx_room       (sched_idx_room),
        .ctl_fit              (ctl_fit),
        .grant_ctl            (grant_ctl),
        .ctl_any              (ctl_any),
        .ctl_dom_pick         (ctl_dom_pick),
        .ctl_domain           (ctl_domain),
        .ctl_is_idx           (ctl_is_idx),
        .ctl_beats            (ctl_beats),
        .ctl_laddr            (ctl_laddr),
        .ctl_dest_id          (ctl_dest_id)
    );

    // Class choice
    wire ctl_first = (ctl_streak != CTL_STREAK_MAX);
    wire ctl_cand  = ctl_free && ctl_any;
    wire row_cand  = row_free && (turn_fit || spare_any);

    assign grant_ctl     = ctl_cand && (ctl_first || !row_cand);
    assign grant_row     = row_cand && !grant_ctl;
    assign grant_row_dom = !grant_row ? {NUM_DOMAINS{1'b0}} : turn_fit ? turn_onehot : spare_pick;
    assign grant_ctl_dom = grant_ctl ? ctl_dom_pick : {NUM_DOMAINS{1'b0}};

    // Granted queue
    reg [NUM_QUEUES-1:0] pop;
    reg [QUEUE_W-1:0]    pop_queue;
    integer              p;

    always @(*) begin
        pop       = {NUM_QUEUES{1'b0}};
        pop_queue = {QUEUE_W{1'b0}};
        for (p = 0; p < NUM_DOMAINS; p = p + 1) begin
            if (grant_row_dom[p]) begin
                pop       = pop | dom_pick[p*NUM_QUEUES+:NUM_QUEUES];
                pop_queue = pop_queue | dom_queue[p*QUEUE_W+:QUEUE_W];
            end
        end
    end

    assign sched_row_pop = pop;

    // Turn and priority state
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            turn_valid  <= 1'b0;
            turn_domain <= {DOMAIN_W{1'b0}};
            ctl_streak  <= CTL_STREAK_MAX;
        end else begin
            if (turn_pass) begin
                turn_valid <= |dom_ready;
                if (|dom_ready) begin
                    turn_domain <= next_turn_index;
                end
            end
            if (grant_ctl) begin
                ctl_streak <= ctl_streak + {1'b0, ctl_first};
            end else if (grant_row) begin
                ctl_streak <= 2'd0;
            end
        end
    end

    // Deficit update: clear credit on a drop, add the quantum on a new turn,
    // charge the grant
    integer                  c;
    reg signed [DEF_SW-1:0]  def_base;
    reg signed [DEF_SW-1:0]  def_add;
    reg signed [DEF_SW-1:0]  def_charge;
    reg signed [DEF_SW-1:0]  def_sum;
    reg signed [DEF_SW-1:0]  def_next [0:NUM_DOMAINS-1];
    reg        [QUANT_W-1:0] quantum;

    always @(*) begin
        for (c = 0; c < NUM_DOMAINS; c = c + 1) begin
            def_base = deficit[c];
            if (turn_pass && turn_drop && (turn_domain == c[DOMAIN_W-1:0]) && !deficit[c][DEF_SW-1]) begin
                def_base = {DEF_SW{1'b0}};
            end
            quantum = regs_d_weight[c*WEIGHT_W+:WEIGHT_W] * QUANTUM;
            def_add = (turn_pass && next_turn[c]) ?
                      $signed({{(DEF_SW-QUANT_W){1'b0}}, quantum}) : {DEF_SW{1'b0}};
            def_charge = {DEF_SW{1'b0}};
            if (grant_row_dom[c]) begin
                def_charge = $signed({{(DEF_SW-BYTES_W){1'b0}}, dom_bytes[c*BYTES_W+:BYTES_W]});
            end else if (grant_ctl_dom[c]) begin
                def_charge = $signed({{(DEF_SW-CTL_BEATS_W-LINE_OFS_W){1'b0}}, ctl_beats,
                                      {LINE_OFS_W{1'b0}}});
            end
            def_sum = def_base + def_add - def_charge;
            def_next[c] = (def_sum < $signed(DEF_FLOOR)) ? $signed(DEF_FLOOR) : def_sum;
        end
    end

    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_state
            reg signed [DEF_SW-1:0] deficit_q;
            reg                     hold_valid_q;
            reg        [QUEUE_W-1:0] hold_queue_q;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    deficit_q <= {DEF_SW{1'b0}};
                end else begin
                    deficit_q <= def_next[gd];
                end
            end

            // Bag turns follow the granted item
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    hold_valid_q <= 1'b0;
                    hold_queue_q <= {QUEUE_W{1'b0}};
                end else if (grant_row_dom[gd]) begin
                    hold_valid_q <= dom_cont[gd];
                    hold_queue_q <= dom_queue[gd*QUEUE_W+:QUEUE_W];
                end
            end

            assign deficit[gd]    = deficit_q;
            assign hold_valid[gd] = hold_valid_q;
            assign hold_queue[gd] = hold_queue_q;
        end
    endgenerate

    // Output stage
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sched_ctl_valid <= 1'b0;
            sched_row_valid <= 1'b0;
        end else begin
            if (grant_ctl) begin
                sched_ctl_valid <= 1'b1;
            end else if (rdq_ctl_ready) begin
                sched_ctl_valid <= 1'b0;
            end
            if (grant_row) begin
                sched_row_valid <= 1'b1;
            end else if (rob_row_ready) begin
                sched_row_valid <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (grant_ctl) begin
            sched_ctl_domain  <= ctl_domain;
            sched_ctl_beats   <= ctl_beats;
            sched_ctl_addr    <= {ctl_laddr, {LINE_OFS_W{1'b0}}};
            sched_ctl_dest    <= ctl_is_idx ? DEST_STAGE : DEST_DESC;
            sched_ctl_dest_id <= ctl_dest_id;
        end
        if (grant_row) begin
            sched_row_meta  <= idx_row_meta[pop_queue*RM_W+:RM_W];
            sched_row_addr  <= idx_row_addr[pop_queue*ADDR_W+:ADDR_W];
            sched_row_split <= idx_row_split[pop_queue*ROW_LINES_W+:ROW_LINES_W];
        end
    end

    // The queue is part of the slot and line ids
    wire unused_inputs = |{dfetch_rd_queue, idx_rd_queue, line_ctl_all, line_ctl_rsv};

endmodule
