// Control-read holding of emp_sched. Every descriptor or array read offered
// while its domain's four-entry FIFO has room is taken in that cycle, and the
// held reads of each source are picked round robin between domains whose tag
// counters fit, so a domain at its tag maximum never stops another domain's
// reads. Grants come from the FIFO heads only, so no offer reaches the grant
// in the cycle it arrives. The pick is made both with and without a pool claim,
// and the claim, which settles late, selects one.
module emp_sched_ctl (
    clk,
    rst_n,
    dfetch_rd_valid,
    sched_dfetch_rd_ready,
    dfetch_rd_domain,
    dfetch_rd_addr,
    dfetch_rd_dslot,
    sched_dfetch_room,
    idx_rd_valid,
    sched_idx_rd_ready,
    idx_rd_domain,
    idx_rd_addr,
    idx_rd_beats,
    idx_rd_sline,
    sched_idx_room,
    ctl_fit_pool,
    ctl_fit_own,
    claim,
    grant_ctl,
    ctl_any,
    ctl_dom_pick,
    ctl_domain,
    ctl_is_idx,
    ctl_beats,
    ctl_laddr,
    ctl_dest_id,
    idx_head_beats
);

    `include "emp_defs.vh"

    localparam LADDR_W = ADDR_W - LINE_OFS_W;
    localparam HOLD_DEPTH = 4;
    localparam HOLD_CNT_W = 3;
    localparam DESC_HOLD_W = LADDR_W + DSLOT_W;
    localparam IDX_HOLD_W = LADDR_W + CTL_BEATS_W + STAGE_ID_W;

    // Room is reported while two entries are free, so an offer that a source
    // registers from this cycle's bit still finds one next cycle.
    localparam [HOLD_CNT_W-1:0] HOLD_FULL = HOLD_DEPTH;
    localparam [HOLD_CNT_W-1:0] ROOM_MAX = HOLD_DEPTH - 2;

    input wire clk;
    input wire rst_n;

    // Descriptor reads
    input wire dfetch_rd_valid;
    output wire sched_dfetch_rd_ready;
    input wire [DOMAIN_W-1:0] dfetch_rd_domain;
    input wire [ADDR_W-1:0] dfetch_rd_addr;
    input wire [DSLOT_W-1:0] dfetch_rd_dslot;
    output wire [NUM_DOMAINS-1:0] sched_dfetch_room;

    // Array reads
    input wire idx_rd_valid;
    output wire sched_idx_rd_ready;
    input wire [DOMAIN_W-1:0] idx_rd_domain;
    input wire [ADDR_W-1:0] idx_rd_addr;
    input wire [CTL_BEATS_W-1:0] idx_rd_beats;
    input wire [STAGE_ID_W-1:0] idx_rd_sline;
    output wire [NUM_DOMAINS-1:0] sched_idx_room;

    // Choice
    input wire [NUM_DOMAINS-1:0] ctl_fit_pool;
    input wire [NUM_DOMAINS-1:0] ctl_fit_own;
    input wire claim;
    input wire grant_ctl;
    output wire ctl_any;
    output wire [NUM_DOMAINS-1:0] ctl_dom_pick;
    output reg [DOMAIN_W-1:0] ctl_domain;
    output wire ctl_is_idx;
    output wire [CTL_BEATS_W-1:0] ctl_beats;
    output wire [LADDR_W-1:0] ctl_laddr;
    output wire [STAGE_ID_W-1:0] ctl_dest_id;
    output wire [NUM_DOMAINS*CTL_BEATS_W-1:0] idx_head_beats;

    // Lowest request at or above the mask, else the lowest request
    function [NUM_DOMAINS-1:0] rr_pick;
        input [NUM_DOMAINS-1:0] request;
        input [NUM_DOMAINS-1:0] mask;
        reg [NUM_DOMAINS-1:0] masked;
        begin
            masked  = request & mask;
            rr_pick = (|masked) ? (masked & (~masked + 1'b1)) : (request & (~request + 1'b1));
        end
    endfunction

    reg accept_en;
    reg idx_first;

    // Holding FIFOs
    wire [NUM_DOMAINS-1:0]             desc_space;
    wire [NUM_DOMAINS-1:0]             desc_room;
    wire [NUM_DOMAINS-1:0]             desc_waiting;
    wire [NUM_DOMAINS-1:0]             desc_pop;
    wire [NUM_DOMAINS-1:0]             desc_in_ready;
    wire [NUM_DOMAINS*DESC_HOLD_W-1:0] desc_head;
    wire [NUM_DOMAINS-1:0]             idx_space;
    wire [NUM_DOMAINS-1:0]             idx_room;
    wire [NUM_DOMAINS-1:0]             idx_waiting;
    wire [NUM_DOMAINS-1:0]             idx_pop;
    wire [NUM_DOMAINS-1:0]             idx_in_ready;
    wire [NUM_DOMAINS*IDX_HOLD_W-1:0]  idx_head;
    wire                               desc_take = dfetch_rd_valid && accept_en && desc_space[dfetch_rd_domain];
    wire                               idx_take = idx_rd_valid && accept_en && idx_space[idx_rd_domain];
    wire [DESC_HOLD_W-1:0]             desc_entry = {dfetch_rd_addr[ADDR_W-1:LINE_OFS_W], dfetch_rd_dslot};
    wire [IDX_HOLD_W-1:0]              idx_entry = {idx_rd_addr[ADDR_W-1:LINE_OFS_W], idx_rd_beats, idx_rd_sline};
    wire                               grant_desc;
    wire                               grant_idx;

    genvar gd;
    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_hold
            wire [HOLD_CNT_W-1:0] desc_count;
            wire [HOLD_CNT_W-1:0] idx_count;

            emp_fifo #(
                .WIDTH(DESC_HOLD_W),
                .DEPTH(HOLD_DEPTH),
                .CNT_W(HOLD_CNT_W)
            ) u_desc_hold (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (desc_take && (dfetch_rd_domain == gd)),
                .in_ready (desc_in_ready[gd]),
                .in_data  (desc_entry),
                .out_valid(desc_waiting[gd]),
                .out_ready(desc_pop[gd]),
                .out_data (desc_head[gd*DESC_HOLD_W+:DESC_HOLD_W]),
                .count    (desc_count)
            );

            emp_fifo #(
                .WIDTH(IDX_HOLD_W),
                .DEPTH(HOLD_DEPTH),
                .CNT_W(HOLD_CNT_W)
            ) u_idx_hold (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (idx_take && (idx_rd_domain == gd)),
                .in_ready (idx_in_ready[gd]),
                .in_data  (idx_entry),
                .out_valid(idx_waiting[gd]),
                .out_ready(idx_pop[gd]),
                .out_data (idx_head[gd*IDX_HOLD_W+:IDX_HOLD_W]),
                .count    (idx_count)
            );

            // Space and room come from the counts alone, which keeps the
            // grant off the ready paths back to emp_dfetch and emp_idx
            assign desc_space[gd] = (desc_count != HOLD_FULL);
            assign idx_space[gd]  = (idx_count != HOLD_FULL);
            assign desc_room[gd]  = accept_en && (desc_count <= ROOM_MAX);
            assign idx_room[gd]   = accept_en && (idx_count <= ROOM_MAX);

            assign idx_head_beats[gd*CTL_BEATS_W+:CTL_BEATS_W] = idx_head[gd*IDX_HOLD_W+STAGE_ID_W+:CTL_BEATS_W];
        end
    endgenerate

    assign sched_dfetch_room = desc_room;
    assign sched_idx_room    = idx_room;

    // Domain choice per source, round robin, for both claim cases
    reg  [NUM_DOMAINS-1:0] desc_mask;
    reg  [NUM_DOMAINS-1:0] idx_mask;
    wire [NUM_DOMAINS-1:0] desc_pool_req = desc_waiting & ctl_fit_pool;
    wire [NUM_DOMAINS-1:0] desc_own_req  = desc_waiting & ctl_fit_own;
    wire [NUM_DOMAINS-1:0] idx_pool_req  = idx_waiting & ctl_fit_pool;
    wire [NUM_DOMAINS-1:0] idx_own_req   = idx_waiting & ctl_fit_own;
    wire [NUM_DOMAINS-1:0] desc_pool_pick = rr_pick(desc_pool_req, desc_mask);
    wire [NUM_DOMAINS-1:0] desc_own_pick  = rr_pick(desc_own_req, desc_mask);
    wire [NUM_DOMAINS-1:0] idx_pool_pick  = rr_pick(idx_pool_req, idx_mask);
    wire [NUM_DOMAINS-1:0] idx_own_pick   = rr_pick(idx_own_req, idx_mask);
    wire [NUM_DOMAINS-1:0] desc_dom_pick  = claim ? desc_own_pick : desc_pool_pick;
    wire [NUM_DOMAINS-1:0] idx_dom_pick   = claim ? idx_own_pick : idx_pool_pick;
    wire                   desc_any       = claim ? |desc_own_req : |desc_pool_req;
    wire                   idx_any        = claim ? |idx_own_req : |idx_pool_req;

    // Domains above the winner go first next time
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            desc_mask <= {NUM_DOMAINS{1'b1}};
            idx_mask  <= {NUM_DOMAINS{1'b1}};
        end else begin
            if (grant_desc) begin
                desc_mask <= ~((desc_dom_pick << 1) - 1'b1) & ~desc_dom_pick;
            end
            if (grant_idx) begin
                idx_mask <= ~((idx_dom_pick << 1) - 1'b1) & ~idx_dom_pick;
            end
        end
    end

    // Source choice, alternating while both have a read
    assign ctl_any         = desc_any || idx_any;
    assign ctl_is_idx      = idx_any && (!desc_any || idx_first);
    assign grant_desc      = grant_ctl && !ctl_is_idx;
    assign grant_idx       = grant_ctl && ctl_is_idx;
    assign desc_pop        = grant_desc ? desc_dom_pick : {NUM_DOMAINS{1'b0}};
    assign idx_pop         = grant_idx ? idx_dom_pick : {NUM_DOMAINS{1'b0}};

    assign sched_dfetch_rd_ready = desc_take;
    assign sched_idx_rd_ready    = idx_take;

    // Chosen read
    reg  [DESC_HOLD_W-1:0] desc_held_entry;
    reg  [IDX_HOLD_W-1:0]  idx_held_entry;
    integer                s;

    assign ctl_dom_pick = ctl_is_idx ? idx_dom_pick : desc_dom_pick;

    always @(*) begin
        ctl_domain      = {DOMAIN_W{1'b0}};
        desc_held_entry = {DESC_HOLD_W{1'b0}};
        idx_held_entry  = {IDX_HOLD_W{1'b0}};
        for (s = 0; s < NUM_DOMAINS; s = s + 1) begin
            if (ctl_dom_pick[s]) begin
                ctl_domain = ctl_domain | s[DOMAIN_W-1:0];
            end
            if (desc_dom_pick[s]) begin
                desc_held_entry = desc_held_entry | desc_head[s*DESC_HOLD_W+:DESC_HOLD_W];
            end
            if (idx_dom_pick[s]) begin
                idx_held_entry = idx_held_entry | idx_head[s*IDX_HOLD_W+:IDX_HOLD_W];
            end
        end
    end

    assign ctl_beats   = ctl_is_idx ? idx_held_entry[STAGE_ID_W+:CTL_BEATS_W] : {{(CTL_BEATS_W-1){1'b0}}, 1'b1};
    assign ctl_laddr   = ctl_is_idx ? idx_held_entry[IDX_HOLD_W-1:CTL_BEATS_W+STAGE_ID_W] :
                         desc_held_entry[DESC_HOLD_W-1:DSLOT_W];
    assign ctl_dest_id = ctl_is_idx ? idx_held_entry[STAGE_ID_W-1:0] :
                         {{(STAGE_ID_W-DSLOT_W){1'b0}}, desc_held_entry[DSLOT_W-1:0]};

    // Takes start one cycle after reset, and the sources alternate
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            accept_en <= 1'b0;
            idx_first <= 1'b0;
        end else begin
            accept_en <= 1'b1;
            if (grant_ctl) begin
                idx_first <= !ctl_is_idx;
            end
        end
    end

    // Control reads are line aligned
    wire unused_inputs = |{dfetch_rd_addr[LINE_OFS_W-1:0], idx_rd_addr[LINE_OFS_W-1:0], desc_in_ready, idx_in_ready};

endmodule
