// Read scheduler. Each cycle it grants at most one request, a control read
// (descriptor or array) to emp_rdq or a row stream item to emp_rob, and charges
// its tags, lines and bytes in the same cycle. Domains share rows by deficit
// round robin in bytes, with the turn holder claiming the shared pool when it
// is short. Each domain's next item is picked a cycle ahead (emp_sched_cand),
// so the selection starts from registered candidates and counters, and a
// second stage only drives the outputs. Update rows also take an entry of the
// update table (emp_sched_upd), a third quota resource, and a domain whose
// head row is already in the table is passed over until that row is freed.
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
    rob_line_free_domain,
    regs_d_ent_rsv,
    regs_d_ent_max,
    wr_ent_free_valid,
    wr_ent_free_idx,
    rob_ent_free_valid,
    rob_ent_free_idx
);

    `include "emp_defs.vh"

    // Update jobs
    input wire [NUM_DOMAINS*ENT_CNT_W-1:0] regs_d_ent_rsv;
    input wire [NUM_DOMAINS*ENT_CNT_W-1:0] regs_d_ent_max;
    input wire wr_ent_free_valid;
    input wire [ENT_W-1:0] wr_ent_free_idx;
    input wire rob_ent_free_valid;
    input wire [ENT_W-1:0] rob_ent_free_idx;

    input wire clk;
    input wire rst_n;

    // Configuration
    input wire [NUM_QUEUES*DOMAIN_W-1:0] regs_q_domain;
    input wire [NUM_DOMAINS*WEIGHT_W-1:0] regs_d_weight;
    input wire [NUM_DOMAINS*TAG_CNT_W-1:0] regs_d_tag_rsv;
    input wire [NUM_DOMAINS*TAG_CNT_W-1:0] regs_d_tag_max;
    input wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_rsv;
    input wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_max;

    // Descriptor reads
    input wire dfetch_rd_valid;
    output wire sched_dfetch_rd_ready;
    input wire [QUEUE_W-1:0] dfetch_rd_queue;
    input wire [DOMAIN_W-1:0] dfetch_rd_domain;
    input wire [ADDR_W-1:0] dfetch_rd_addr;
    input wire [DSLOT_W-1:0] dfetch_rd_dslot;
    output wire [NUM_DOMAINS-1:0] sched_dfetch_room;

    // Array reads
    input wire idx_rd_valid;
    output wire sched_idx_rd_ready;
    input wire [QUEUE_W-1:0] idx_rd_queue;
    input wire [DOMAIN_W-1:0] idx_rd_domain;
    input wire [ADDR_W-1:0] idx_rd_addr;
    input wire [CTL_BEATS_W-1:0] idx_rd_beats;
    input wire [STAGE_ID_W-1:0] idx_rd_sline;
    output wire [NUM_DOMAINS-1:0] sched_idx_room;

    // Row stream heads
    input wire [NUM_QUEUES-1:0] idx_row_valid;
    input wire [NUM_QUEUES*RM_W-1:0] idx_row_meta;
    input wire [NUM_QUEUES*ADDR_W-1:0] idx_row_addr;
    input wire [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    output wire [NUM_QUEUES-1:0] sched_row_pop;

    // Control read grants
    output reg sched_ctl_valid;
    input wire rdq_ctl_ready;
    output reg [DOMAIN_W-1:0] sched_ctl_domain;
    output reg [ADDR_W-1:0] sched_ctl_addr;
    output reg [CTL_BEATS_W-1:0] sched_ctl_beats;
    output reg [DEST_W-1:0] sched_ctl_dest;
    output reg [STAGE_ID_W-1:0] sched_ctl_dest_id;

    // Row grants
    output reg sched_row_valid;
    input wire rob_row_ready;
    output reg [RM_W-1:0] sched_row_meta;
    output reg [ADDR_W-1:0] sched_row_addr;
    output reg [ROW_LINES_W-1:0] sched_row_split;

    // Resource returns
    input wire rdq_tag_free_valid;
    input wire [DOMAIN_W-1:0] rdq_tag_free_domain;
    input wire cache_tag_free_valid;
    input wire [DOMAIN_W-1:0] cache_tag_free_domain;
    input wire rob_line_free_valid;
    input wire [DOMAIN_W-1:0] rob_line_free_domain;

    localparam NEED_W = ROW_LINES_W;
    localparam BYTES_W = ROW_LINES_W + LINE_OFS_W;
    localparam DEF_SW = DEFICIT_W + 2;
    localparam QUANT_W = WEIGHT_W + 12;
    localparam LADDR_W = ADDR_W - LINE_OFS_W;
    localparam WORD_ADDR_W = ADDR_W - 2;

    localparam [1:0] CTL_STREAK_MAX = 2'd2;
    localparam [DEF_SW-1:0] DEF_FLOOR = {2'b11, {DEFICIT_W{1'b0}}};
    localparam [QUANT_W-1:0] QUANTUM = QUANTUM_BYTES;
    localparam [DOMAIN_W-1:0] LAST_DOMAIN = {DOMAIN_W{1'b1}};
    localparam [NUM_DOMAINS-1:0] ONE_DOMAIN = 1;

    // Deficit after a charge, held at the floor
    function signed [DEF_SW-1:0] floored;
        input signed [DEF_SW-1:0] value;
        begin
            floored = (value < $signed(DEF_FLOOR)) ? $signed(DEF_FLOOR) : value;
        end
    endfunction

    // ------------------------------------------------------------------
    // Row candidates

    wire [NUM_DOMAINS-1:0]            grant_row_dom;
    wire [NUM_DOMAINS-1:0]            cand_valid;
    wire [NUM_DOMAINS-1:0]            cand_wait;
    wire [NUM_DOMAINS*NUM_QUEUES-1:0] cand_pick;
    wire [NUM_DOMAINS*NEED_W-1:0]     cand_lines;
    wire [NUM_DOMAINS*NEED_W-1:0]     cand_tags;
    wire [NUM_DOMAINS-1:0]            cand_upd;
    wire [NUM_DOMAINS-1:0]            cand_new;
    wire [NUM_DOMAINS*WORD_ADDR_W-1:0] cand_addr;

    emp_sched_cand u_cand (
        .clk          (clk),
        .rst_n        (rst_n),
        .regs_q_domain(regs_q_domain),
        .idx_row_valid(idx_row_valid),
        .idx_row_meta (idx_row_meta),
        .idx_row_addr (idx_row_addr),
        .idx_row_split(idx_row_split),
        .grant_row_dom(grant_row_dom),
        .cand_valid   (cand_valid),
        .cand_wait    (cand_wait),
        .cand_pick    (cand_pick),
        .cand_lines   (cand_lines),
        .cand_tags    (cand_tags),
        .cand_upd     (cand_upd),
        .cand_new     (cand_new),
        .cand_addr    (cand_addr)
    );

    // ------------------------------------------------------------------
    // Update table

    wire [NUM_DOMAINS-1:0] hz_clear;
    wire [NUM_DOMAINS-1:0] hz_wait;
    wire [ENT_W-1:0]       alloc_ent;
    wire                   ent_free_valid;
    wire [DOMAIN_W-1:0]    ent_free_domain;
    wire                   ent_free2_valid;
    wire [DOMAIN_W-1:0]    ent_free2_domain;

    emp_sched_upd u_upd (
        .clk               (clk),
        .rst_n             (rst_n),
        .cand_upd          (cand_upd),
        .cand_new          (cand_new),
        .cand_addr         (cand_addr),
        .grant_row_dom     (grant_row_dom),
        .wr_ent_free_valid (wr_ent_free_valid),
        .wr_ent_free_idx   (wr_ent_free_idx),
        .rob_ent_free_valid(rob_ent_free_valid),
        .rob_ent_free_idx  (rob_ent_free_idx),
        .hz_clear          (hz_clear),
        .hz_wait           (hz_wait),
        .alloc_ent         (alloc_ent),
        .ent_free_valid    (ent_free_valid),
        .ent_free_domain   (ent_free_domain),
        .ent_free2_valid   (ent_free2_valid),
        .ent_free2_domain  (ent_free2_domain)
    );

    // ------------------------------------------------------------------
    // Tag and line accounting

    // Returns are registered first and counted a cycle late, which only
    // holds a tag or line a cycle longer. It keeps the input ports off the
    // pool sum.
    reg                    rdq_free_q;
    reg  [DOMAIN_W-1:0]    rdq_free_domain_q;
    reg                    cache_free_q;
    reg  [DOMAIN_W-1:0]    cache_free_domain_q;
    reg                    line_free_q;
    reg  [DOMAIN_W-1:0]    line_free_domain_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rdq_free_q          <= 1'b0;
            rdq_free_domain_q   <= {DOMAIN_W{1'b0}};
            cache_free_q        <= 1'b0;
            cache_free_domain_q <= {DOMAIN_W{1'b0}};
            line_free_q         <= 1'b0;
            line_free_domain_q  <= {DOMAIN_W{1'b0}};
        end else begin
            rdq_free_q          <= rdq_tag_free_valid;
            rdq_free_domain_q   <= rdq_tag_free_domain;
            cache_free_q        <= cache_tag_free_valid;
            cache_free_domain_q <= cache_tag_free_domain;
            line_free_q         <= rob_line_free_valid;
            line_free_domain_q  <= rob_line_free_domain;
        end
    end

    wire [NUM_DOMAINS-1:0] grant_ctl_dom;
    wire [NUM_DOMAINS-1:0] line_in_max;
    wire [NUM_DOMAINS-1:0] line_ctl_in_max;
    wire [NUM_DOMAINS-1:0] line_fit_all;
    wire [NUM_DOMAINS-1:0] line_fit_rsv;
    wire [NUM_DOMAINS-1:0] tag_in_max;
    wire [NUM_DOMAINS-1:0] tag_ctl_in_max;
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
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_rsv       (regs_d_line_rsv),
        .cfg_max       (regs_d_line_max),
        .free_valid    (line_free_q),
        .free_domain   (line_free_domain_q),
        .free2_valid   (1'b0),
        .free2_domain  ({DOMAIN_W{1'b0}}),
        .row_need      (cand_lines),
        .grant_row     (grant_row_dom),
        .grant_ctl     (grant_ctl_dom),
        .row_in_max    (line_in_max),
        .row_ctl_in_max(line_ctl_in_max),
        .row_fit_all   (line_fit_all),
        .row_fit_rsv   (line_fit_rsv),
        .ctl_fit_all   (line_ctl_all),
        .ctl_fit_rsv   (line_ctl_rsv)
    );

    emp_sched_acct #(
        .CNT_W   (TAG_CNT_W),
        .TOTAL   (NUM_TAGS),
        .CTL_NEED(1),
        .DOMAINS (NUM_DOMAINS),
        .DOMAIN_W(DOMAIN_W),
        .NEED_W  (NEED_W)
    ) u_tag_acct (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_rsv       (regs_d_tag_rsv),
        .cfg_max       (regs_d_tag_max),
        .free_valid    (rdq_free_q),
        .free_domain   (rdq_free_domain_q),
        .free2_valid   (cache_free_q),
        .free2_domain  (cache_free_domain_q),
        .row_need      (cand_tags),
        .grant_row     (grant_row_dom),
        .grant_ctl     (grant_ctl_dom),
        .row_in_max    (tag_in_max),
        .row_ctl_in_max(tag_ctl_in_max),
        .row_fit_all   (tag_fit_all),
        .row_fit_rsv   (tag_fit_rsv),
        .ctl_fit_all   (ctl_fit_all),
        .ctl_fit_rsv   (ctl_fit_rsv)
    );

    // Entries are charged one per UPD and returned from the table
    wire [NUM_DOMAINS-1:0] ent_in_max;
    wire [NUM_DOMAINS-1:0] ent_fit_all;
    wire [NUM_DOMAINS-1:0] ent_fit_rsv;
    wire [NUM_DOMAINS-1:0] ent_ctl_in_max;
    wire [NUM_DOMAINS-1:0] ent_ctl_all;
    wire [NUM_DOMAINS-1:0] ent_ctl_rsv;

    emp_sched_acct #(
        .CNT_W   (ENT_CNT_W),
        .TOTAL   (NUM_ENTS),
        .CTL_NEED(0),
        .DOMAINS (NUM_DOMAINS),
        .DOMAIN_W(DOMAIN_W),
        .NEED_W  (1)
    ) u_ent_acct (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_rsv       (regs_d_ent_rsv),
        .cfg_max       (regs_d_ent_max),
        .free_valid    (ent_free_valid),
        .free_domain   (ent_free_domain),
        .free2_valid   (ent_free2_valid),
        .free2_domain  (ent_free2_domain),
        .row_need      (cand_upd),
        .grant_row     (grant_row_dom),
        .grant_ctl     (grant_ctl_dom),
        .row_in_max    (ent_in_max),
        .row_ctl_in_max(ent_ctl_in_max),
        .row_fit_all   (ent_fit_all),
        .row_fit_rsv   (ent_fit_rsv),
        .ctl_fit_all   (ent_ctl_all),
        .ctl_fit_rsv   (ent_ctl_rsv)
    );

    wire [NUM_DOMAINS-1:0] row_in_max  = line_in_max & tag_in_max & ent_in_max;
    wire [NUM_DOMAINS-1:0] row_fit_all = line_fit_all & tag_fit_all;
    wire [NUM_DOMAINS-1:0] row_fit_rsv = line_fit_rsv & tag_fit_rsv & ent_fit_rsv;

    // ------------------------------------------------------------------
    // Domain turn

    // A ROW is charged 64 bytes a line and a marker its one line
    wire signed [DEF_SW-1:0]  deficit [0:NUM_DOMAINS-1];
    wire [NUM_DOMAINS*BYTES_W-1:0] cand_bytes;
    wire [NUM_DOMAINS-1:0]    deficit_ok;

    genvar gd;
    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_need
            wire [BYTES_W-1:0] bytes = {cand_lines[gd*NEED_W+:NEED_W], {LINE_OFS_W{1'b0}}};

            assign cand_bytes[gd*BYTES_W +: BYTES_W] = bytes;
            assign deficit_ok[gd] = deficit[gd] >= $signed({{(DEF_SW-BYTES_W){1'b0}}, bytes});
        end
    endgenerate

    // A domain that was granted in the last cycle waits for its next
    // candidate. It keeps the turn meanwhile and counts as ready when the
    // turn is passed on, so the one-cycle gap costs it neither. A UPD head
    // waiting for its lookup is treated the same way, and one found in the
    // table counts as a domain with nothing to send.
    reg                    turn_valid;
    reg  [DOMAIN_W-1:0]    turn_domain;
    wire [NUM_DOMAINS-1:0] turn_onehot = turn_valid ? (ONE_DOMAIN << turn_domain) : {NUM_DOMAINS{1'b0}};
    wire [NUM_DOMAINS-1:0] dom_ready   = cand_valid & row_in_max & hz_clear;
    wire [NUM_DOMAINS-1:0] dom_wait    = cand_wait | (hz_wait & row_in_max);
    wire [NUM_DOMAINS-1:0] dom_next    = dom_ready | dom_wait;
    wire                   turn_ok     = |(turn_onehot & dom_ready & deficit_ok);
    wire                   turn_lt_fit = |(turn_onehot & row_fit_all);
    wire                   turn_ent_fit = |(turn_onehot & ent_fit_all);
    wire                   turn_fit    = turn_ok && turn_lt_fit && turn_ent_fit;
    wire                   turn_wait   = |(turn_onehot & dom_wait);
    wire                   turn_pass   = !turn_ok && !turn_wait;
    wire                   turn_drop   = |(turn_onehot & ~dom_next);

    // The claim is kept per resource. A holder short of lines or tags holds
    // the other domains to their own reservations, one short of entries only
    // leaves them the line and tag pools.
    wire                   claim       = turn_ok && !turn_lt_fit;
    wire                   ent_claim   = turn_ok && turn_lt_fit && !turn_ent_fit;

    // Next turn: first ready domain after the holder, the holder itself last
    wire [NUM_DOMAINS-1:0] above_turn  = ~((ONE_DOMAIN << (turn_domain + 1'b1)) - 1'b1);
    wire [NUM_DOMAINS-1:0] after_mask  = (turn_domain == LAST_DOMAIN) ? {NUM_DOMAINS{1'b0}} : above_turn;
    wire [NUM_DOMAINS-1:0] next_after  = dom_next & after_mask;
    wire [NUM_DOMAINS-1:0] next_turn   = (|next_after) ? (next_after & (~next_after + 1'b1)) :
                                                          (dom_next & (~dom_next + 1'b1));
    reg  [DOMAIN_W-1:0]    next_turn_index;
    integer                t;

    always @* begin
        next_turn_index = {DOMAIN_W{1'b0}};
        for (t = 0; t < NUM_DOMAINS; t = t + 1) begin
            if (next_turn[t]) begin
                next_turn_index = next_turn_index | t[DOMAIN_W-1:0];
            end
        end
    end

    // Rows outside the turn may only use their own reservations. Both picks
    // share one round robin pointer, and the entry claim, which settles
    // late, selects one.
    wire [NUM_DOMAINS-1:0] spare_own  = dom_ready & row_fit_rsv & ~turn_onehot;
    wire [NUM_DOMAINS-1:0] spare_pool = dom_ready & row_fit_all & ent_fit_rsv & ~turn_onehot;
    reg  [NUM_DOMAINS-1:0] spare_mask;
    wire [NUM_DOMAINS-1:0] spare_own_masked  = spare_own & spare_mask;
    wire [NUM_DOMAINS-1:0] spare_pool_masked = spare_pool & spare_mask;
    wire [NUM_DOMAINS-1:0] spare_own_pick  = (|spare_own_masked) ? (spare_own_masked & (~spare_own_masked + 1'b1)) :
                                                                    (spare_own & (~spare_own + 1'b1));
    wire [NUM_DOMAINS-1:0] spare_pool_pick = (|spare_pool_masked) ?
                                             (spare_pool_masked & (~spare_pool_masked + 1'b1)) :
                                             (spare_pool & (~spare_pool + 1'b1));
    wire [NUM_DOMAINS-1:0] spare_pick = ent_claim ? spare_pool_pick : spare_own_pick;
    wire                   spare_any  = ent_claim ? |spare_pool : |spare_own;
    wire                   grant_row;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            spare_mask <= {NUM_DOMAINS{1'b1}};
        end else if (grant_row && !turn_fit) begin
            spare_mask <= ~((spare_pick << 1) - 1'b1) & ~spare_pick;
        end
    end

    // ------------------------------------------------------------------
    // Control reads

    // Control reads take priority over rows for two grants after each row
    // grant, so neither class starves the other. Each takes one tag of its
    // domain and is charged 64 bytes a beat, and while a turn holder claims
    // the pool they may only use their domain's own tag reservation.
    // A control read also leaves room under the tag maximum for its domain's
    // waiting row, or a stream of them could hold a wide cacheable row off
    // for good. The gap cycle after each row grant lets them through.
    reg  [1:0]             ctl_streak;
    wire                   ctl_free = !sched_ctl_valid || rdq_ctl_ready;
    wire                   row_free = !sched_row_valid || rob_row_ready;
    wire [NUM_DOMAINS-1:0] ctl_room = ~cand_valid | tag_ctl_in_max;
    wire [NUM_DOMAINS-1:0] ctl_fit_pool = ctl_fit_all & ctl_room;
    wire [NUM_DOMAINS-1:0] ctl_fit_own  = ctl_fit_rsv & ctl_room;
    wire                   grant_ctl;
    wire                   ctl_any;
    wire [NUM_DOMAINS-1:0] ctl_dom_pick;
    wire [DOMAIN_W-1:0]    ctl_domain;
    wire                   ctl_is_idx;
    wire [CTL_BEATS_W-1:0] ctl_beats;
    wire [LADDR_W-1:0]     ctl_laddr;
    wire [STAGE_ID_W-1:0]  ctl_dest_id;
    wire [NUM_DOMAINS*CTL_BEATS_W-1:0] idx_head_beats;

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
        .ctl_fit_pool         (ctl_fit_pool),
        .ctl_fit_own          (ctl_fit_own),
        .claim                (claim),
        .grant_ctl            (grant_ctl),
        .ctl_any              (ctl_any),
        .ctl_dom_pick         (ctl_dom_pick),
        .ctl_domain           (ctl_domain),
        .ctl_is_idx           (ctl_is_idx),
        .ctl_beats            (ctl_beats),
        .ctl_laddr            (ctl_laddr),
        .ctl_dest_id          (ctl_dest_id),
        .idx_head_beats       (idx_head_beats)
    );

    // ------------------------------------------------------------------
    // Grant

    wire ctl_first = (ctl_streak != CTL_STREAK_MAX);
    wire ctl_cand  = ctl_free && ctl_any;
    wire row_cand  = row_free && (turn_fit || spare_any);

    assign grant_ctl     = ctl_cand && (ctl_first || !row_cand);
    assign grant_row     = row_cand && !grant_ctl;
    assign grant_ctl_dom = grant_ctl ? ctl_dom_pick : {NUM_DOMAINS{1'b0}};

    // The domain and queue that a row grant would take are known before the
    // grant, which then only gates them
    wire [NUM_DOMAINS-1:0] row_dom = turn_fit ? turn_onehot : spare_pick;
    reg  [NUM_QUEUES-1:0]  row_pick;
    integer                p;

    always @* begin
        row_pick = {NUM_QUEUES{1'b0}};
        for (p = 0; p < NUM_DOMAINS; p = p + 1) begin
            if (row_dom[p]) begin
                row_pick = row_pick | cand_pick[p*NUM_QUEUES+:NUM_QUEUES];
            end
        end
    end

    assign grant_row_dom = grant_row ? row_dom : {NUM_DOMAINS{1'b0}};
    assign sched_row_pop = grant_row ? row_pick : {NUM_QUEUES{1'b0}};

    // Turn and priority state
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            turn_valid  <= 1'b0;
            turn_domain <= {DOMAIN_W{1'b0}};
            ctl_streak  <= CTL_STREAK_MAX;
        end else begin
            if (turn_pass) begin
                turn_valid <= |dom_next;
                if (|dom_next) begin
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

    // ------------------------------------------------------------------
    // Deficits

    // The credit of a holder that drops out is cleared, a new holder gets
    // its quantum, and the grant is charged. Every outcome is formed from
    // flops, so the turn and the grant only select one. A control read is
    // charged its own domain's head, one beat for a descriptor.
    localparam [DEF_SW-1:0] DESC_CHARGE = {{(DEF_SW - LINE_OFS_W - 1) {1'b0}}, 1'b1, {LINE_OFS_W{1'b0}}};

    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_deficit
            localparam [DOMAIN_W-1:0] DOMAIN_ID = gd;

            reg         [QUANT_W-1:0] quantum_q;
            reg  signed [DEF_SW-1:0]  deficit_q;

            // A WEIGHT write reaches the quantum a cycle later
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    quantum_q <= {QUANT_W{1'b0}};
                end else begin
                    quantum_q <= regs_d_weight[gd*WEIGHT_W+:WEIGHT_W] * QUANTUM;
                end
            end

            wire signed [DEF_SW-1:0] quantum  = $signed({{(DEF_SW-QUANT_W){1'b0}}, quantum_q});
            wire signed [DEF_SW-1:0] row_cost = $signed({{(DEF_SW-BYTES_W){1'b0}}, cand_bytes[gd*BYTES_W +: BYTES_W]});
            wire signed [DEF_SW-1:0] idx_cost = $signed({{(DEF_SW-CTL_BEATS_W-LINE_OFS_W){1'b0}},
                                                         idx_head_beats[gd*CTL_BEATS_W +: CTL_BEATS_W],
                                                         {LINE_OFS_W{1'b0}}});
            wire signed [DEF_SW-1:0] desc_cost = $signed(DESC_CHARGE);

            // A holder that drops out is never the next holder, so a
            // cleared credit gets no quantum in the same cycle
            wire drop = turn_pass && turn_drop && (turn_domain == DOMAIN_ID) && !deficit_q[DEF_SW-1];
            wire add  = turn_pass && next_turn[gd];

            // Idle, row and control-read outcomes
            wire signed [DEF_SW-1:0] topped     = deficit_q + quantum;
            wire signed [DEF_SW-1:0] row_kept   = floored(deficit_q - row_cost);
            wire signed [DEF_SW-1:0] row_topped = floored(deficit_q + quantum - row_cost);
            wire signed [DEF_SW-1:0] idx_kept   = floored(deficit_q - idx_cost);
            wire signed [DEF_SW-1:0] idx_topped = floored(deficit_q + quantum - idx_cost);
            wire signed [DEF_SW-1:0] desc_kept  = floored(deficit_q - desc_cost);
            wire signed [DEF_SW-1:0] desc_topped = floored(deficit_q + quantum - desc_cost);

            reg  signed [DEF_SW-1:0] idle_next;
            reg  signed [DEF_SW-1:0] row_next;
            reg  signed [DEF_SW-1:0] idx_next;
            reg  signed [DEF_SW-1:0] desc_next;

            // The charges are at most 4 KB, so a cleared credit less a
            // charge never reaches the floor
            always @* begin
                if (drop) begin
                    idle_next = {DEF_SW{1'b0}};
                    row_next  = -row_cost;
                    idx_next  = -idx_cost;
                    desc_next = -desc_cost;
                end else if (add) begin
                    idle_next = topped;
                    row_next  = row_topped;
                    idx_next  = idx_topped;
                    desc_next = desc_topped;
                end else begin
                    idle_next = deficit_q;
                    row_next  = row_kept;
                    idx_next  = idx_kept;
                    desc_next = desc_kept;
                end
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    deficit_q <= {DEF_SW{1'b0}};
                end else if (grant_row_dom[gd]) begin
                    deficit_q <= row_next;
                end else if (grant_ctl_dom[gd]) begin
                    deficit_q <= ctl_is_idx ? idx_next : desc_next;
                end else begin
                    deficit_q <= idle_next;
                end
            end

            assign deficit[gd] = deficit_q;
        end
    endgenerate

    // ------------------------------------------------------------------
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

    // Row payload
    localparam [RM_W-1:0] ENT_MASK = {{(RM_W - ENT_W) {1'b0}}, {ENT_W{1'b1}}} << RM_ENT_LSB;

    reg  [RM_W-1:0]        row_meta;
    reg  [ADDR_W-1:0]      row_addr;
    reg  [ROW_LINES_W-1:0] row_split;
    integer                m;

    always @* begin
        row_meta  = {RM_W{1'b0}};
        row_addr  = {ADDR_W{1'b0}};
        row_split = {ROW_LINES_W{1'b0}};
        for (m = 0; m < NUM_QUEUES; m = m + 1) begin
            if (row_pick[m]) begin
                row_meta  = row_meta | idx_row_meta[m*RM_W +: RM_W];
                row_addr  = row_addr | idx_row_addr[m*ADDR_W +: ADDR_W];
                row_split = row_split | idx_row_split[m*ROW_LINES_W +: ROW_LINES_W];
            end
        end
    end

    // A UPD carries its table entry
    wire            row_is_upd = (row_meta[RM_KIND_LSB+:KIND_W] == KIND_UPD);
    wire [RM_W-1:0] row_ent    = {{(RM_W - ENT_W) {1'b0}}, alloc_ent} << RM_ENT_LSB;

    always @(posedge clk) begin
        if (grant_ctl) begin
            sched_ctl_domain  <= ctl_domain;
            sched_ctl_beats   <= ctl_beats;
            sched_ctl_addr    <= {ctl_laddr, {LINE_OFS_W{1'b0}}};
            sched_ctl_dest    <= ctl_is_idx ? DEST_STAGE : DEST_DESC;
            sched_ctl_dest_id <= ctl_dest_id;
        end
        if (grant_row) begin
            sched_row_meta  <= row_is_upd ? ((row_meta & ~ENT_MASK) | row_ent) : row_meta;
            sched_row_addr  <= row_addr;
            sched_row_split <= row_split;
        end
    end

    // The queue is part of the slot and line ids, and a control read needs
    // no lines
    wire unused_inputs = |{dfetch_rd_queue, idx_rd_queue, line_ctl_all, line_ctl_rsv, line_ctl_in_max, ent_ctl_all,
                           ent_ctl_rsv, ent_ctl_in_max};

endmodule
