// Row candidates of emp_sched. Every cycle we pick each domain's next row
// stream item from the heads of its queues and register it with its line,
// tag and byte need, so the selection in the next cycle starts from flops.
// A domain's queues take turns round robin at bag boundaries, and inside a bag
// only the queue that opened it may send. A domain granted in this cycle has
// no candidate in the next, because its popped queue shows its new head only
// then, and we flag it as waiting so the domain keeps its turn. For the update
// table we also register the row address of a UPD candidate and flag a UPD
// that was not the candidate in the cycle before, so that it gets looked up.
module emp_sched_cand (
    clk,
    rst_n,
    regs_q_domain,
    idx_row_valid,
    idx_row_meta,
    idx_row_addr,
    idx_row_split,
    grant_row_dom,
    cand_valid,
    cand_wait,
    cand_pick,
    cand_lines,
    cand_tags,
    cand_upd,
    cand_new,
    cand_addr
);

    `include "emp_defs.vh"

    localparam WORD_ADDR_W = ADDR_W - 2;

    input wire clk;
    input wire rst_n;

    // Configuration
    input wire [NUM_QUEUES*DOMAIN_W-1:0] regs_q_domain;

    // Row stream heads
    input wire [NUM_QUEUES-1:0] idx_row_valid;
    input wire [NUM_QUEUES*RM_W-1:0] idx_row_meta;
    input wire [NUM_QUEUES*ADDR_W-1:0] idx_row_addr;
    input wire [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;

    // Row grant of this cycle, one bit per domain
    input wire [NUM_DOMAINS-1:0] grant_row_dom;

    // Registered candidates, one per domain
    output wire [NUM_DOMAINS-1:0] cand_valid;
    output wire [NUM_DOMAINS-1:0] cand_wait;
    output wire [NUM_DOMAINS*NUM_QUEUES-1:0] cand_pick;
    output wire [NUM_DOMAINS*ROW_LINES_W-1:0] cand_lines;
    output wire [NUM_DOMAINS*ROW_LINES_W-1:0] cand_tags;
    output wire [NUM_DOMAINS-1:0] cand_upd;
    output wire [NUM_DOMAINS-1:0] cand_new;
    output wire [NUM_DOMAINS*WORD_ADDR_W-1:0] cand_addr;

    localparam NEED_W = ROW_LINES_W;

    localparam [NEED_W-1:0] ONE_LINE = 1;
    localparam [NEED_W-1:0] ONE_TAG = 1;
    localparam [NEED_W-1:0] TWO_TAGS = 2;

    // Head decode per queue
    wire [NUM_QUEUES*NEED_W-1:0] queue_lines;
    wire [NUM_QUEUES*NEED_W-1:0] queue_tags;
    wire [NUM_QUEUES-1:0]        queue_cont;
    wire [NUM_QUEUES-1:0]        queue_upd;

    genvar gq;
    generate
        for (gq = 0; gq < NUM_QUEUES; gq = gq + 1) begin : g_queue
            wire [RM_W-1:0]        meta       = idx_row_meta[gq*RM_W +: RM_W];
            wire [KIND_W-1:0]      kind       = meta[RM_KIND_LSB +: KIND_W];
            wire [ROW_LINES_W-1:0] nlines     = meta[RM_NLINES_LSB +: ROW_LINES_W];
            wire [ROW_LINES_W-1:0] split      = idx_row_split[gq*ROW_LINES_W +: ROW_LINES_W];
            wire                   is_upd     = (kind == KIND_UPD);
            wire                   is_row     = (kind == KIND_ROW) || (kind == KIND_GRAD) || is_upd;
            wire                   in_bag     = is_row || (kind == KIND_ZERO);
            wire [NEED_W-1:0]      burst_tags = (split < nlines) ? TWO_TAGS : ONE_TAG;

            // A cacheable row looks up every line on a tag of its own
            assign queue_lines[gq*NEED_W +: NEED_W] = is_row ? nlines : ONE_LINE;
            assign queue_tags[gq*NEED_W +: NEED_W]  = !is_row ? {NEED_W{1'b0}} :
                                                      meta[RM_CACHE_BIT] ? nlines : burst_tags;
            assign queue_cont[gq] = in_bag && !meta[RM_LAST_BIT];
            assign queue_upd[gq]  = is_upd;
        end
    endgenerate

    // Membership, from the queue registers
    reg  [NUM_DOMAINS*NUM_QUEUES-1:0] in_domain;
    reg  [NUM_DOMAINS*NUM_QUEUES-1:0] member;
    integer                           d;
    integer                           q;

    always @* begin
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
            for (q = 0; q < NUM_QUEUES; q = q + 1) begin
                in_domain[d*NUM_QUEUES+q] = (regs_q_domain[q*DOMAIN_W+:DOMAIN_W] == d[DOMAIN_W-1:0]);
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            member <= {NUM_DOMAINS * NUM_QUEUES{1'b0}};
        end else begin
            member <= in_domain;
        end
    end

    // First allowed queue of each domain, round robin
    wire [NUM_DOMAINS*NUM_QUEUES-1:0] first;
    wire [NUM_DOMAINS-1:0]            any;

    // Need of each domain's first queue
    reg  [NUM_DOMAINS*NEED_W-1:0] lines;
    reg  [NUM_DOMAINS*NEED_W-1:0] tags;
    reg  [NUM_DOMAINS-1:0]        cont;
    reg  [NUM_DOMAINS-1:0]        upd;
    reg  [NUM_DOMAINS*WORD_ADDR_W-1:0] addr;
    integer                       n;
    integer                       k;

    always @* begin
        lines = {NUM_DOMAINS*NEED_W{1'b0}};
        tags  = {NUM_DOMAINS*NEED_W{1'b0}};
        cont  = {NUM_DOMAINS{1'b0}};
        upd   = {NUM_DOMAINS{1'b0}};
        addr  = {NUM_DOMAINS*WORD_ADDR_W{1'b0}};
        for (n = 0; n < NUM_DOMAINS; n = n + 1) begin
            for (k = 0; k < NUM_QUEUES; k = k + 1) begin
                if (first[n*NUM_QUEUES+k]) begin
                    lines[n*NEED_W +: NEED_W] = lines[n*NEED_W +: NEED_W] | queue_lines[k*NEED_W +: NEED_W];
                    tags[n*NEED_W +: NEED_W]  = tags[n*NEED_W +: NEED_W] | queue_tags[k*NEED_W +: NEED_W];
                    cont[n]                   = cont[n] | queue_cont[k];
                    upd[n]                    = upd[n] | queue_upd[k];
                    addr[n*WORD_ADDR_W +: WORD_ADDR_W] = addr[n*WORD_ADDR_W +: WORD_ADDR_W] |
                                                         idx_row_addr[k*ADDR_W+2 +: WORD_ADDR_W];
                end
            end
        end
    end

    // Bag turn, pointer and candidate per domain
    genvar gd;
    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_domain
            reg                   hold_valid;
            reg  [NUM_QUEUES-1:0] hold_pick;
            reg  [NUM_QUEUES-1:0] rr_mask;
            reg                   valid_q;
            reg                   wait_q;
            reg  [NUM_QUEUES-1:0] pick_q;
            reg  [NEED_W-1:0]     lines_q;
            reg  [NEED_W-1:0]     tags_q;
            reg                   cont_q;
            reg                   upd_q;
            reg                   new_q;
            reg  [WORD_ADDR_W-1:0] addr_q;

            wire [NUM_QUEUES-1:0] allowed = hold_valid ? hold_pick : {NUM_QUEUES{1'b1}};
            wire [NUM_QUEUES-1:0] request = idx_row_valid & member[gd*NUM_QUEUES +: NUM_QUEUES] & allowed;
            wire [NUM_QUEUES-1:0] masked  = request & rr_mask;

            assign first[gd*NUM_QUEUES +: NUM_QUEUES] = (|masked) ? (masked & (~masked + 1'b1)) :
                                                                    (request & (~request + 1'b1));
            assign any[gd] = |request;

            // A UPD that stays the candidate keeps its lookup. Anything else
            // that shows as a UPD, even the same row again, is new.
            wire                   next_upd = any[gd] && !grant_row_dom[gd] && upd[gd];
            wire [WORD_ADDR_W-1:0] next_addr = addr[gd*WORD_ADDR_W +: WORD_ADDR_W];
            wire                   same = upd_q && (first[gd*NUM_QUEUES +: NUM_QUEUES] == pick_q) &&
                                          (next_addr == addr_q);

            // Bag turn and round robin pointer. A grant takes the registered
            // candidate, so the pointer moves past that queue.
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    hold_valid <= 1'b0;
                    hold_pick  <= {NUM_QUEUES{1'b0}};
                    rr_mask    <= {NUM_QUEUES{1'b1}};
                end else if (grant_row_dom[gd]) begin
                    hold_valid <= cont_q;
                    hold_pick  <= pick_q;
                    rr_mask    <= ~((pick_q << 1) - 1'b1) & ~pick_q;
                end
            end

            // Candidate
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    valid_q <= 1'b0;
                    wait_q  <= 1'b0;
                    pick_q  <= {NUM_QUEUES{1'b0}};
                    lines_q <= {NEED_W{1'b0}};
                    tags_q  <= {NEED_W{1'b0}};
                    cont_q  <= 1'b0;
                    upd_q   <= 1'b0;
                    new_q   <= 1'b0;
                    addr_q  <= {WORD_ADDR_W{1'b0}};
                end else begin
                    valid_q <= any[gd] && !grant_row_dom[gd];
                    wait_q  <= grant_row_dom[gd];
                    pick_q  <= first[gd*NUM_QUEUES +: NUM_QUEUES];
                    lines_q <= lines[gd*NEED_W +: NEED_W];
                    tags_q  <= tags[gd*NEED_W +: NEED_W];
                    cont_q  <= cont[gd];
                    upd_q   <= next_upd;
                    new_q   <= next_upd && !same;
                    addr_q  <= next_addr;
                end
            end

            assign cand_valid[gd]                         = valid_q;
            assign cand_wait[gd]                          = wait_q;
            assign cand_pick[gd*NUM_QUEUES +: NUM_QUEUES] = pick_q;
            assign cand_lines[gd*NEED_W +: NEED_W]        = lines_q;
            assign cand_tags[gd*NEED_W +: NEED_W]         = tags_q;
            assign cand_upd[gd]                           = upd_q;
            assign cand_new[gd]                           = new_q;
            assign cand_addr[gd*WORD_ADDR_W +: WORD_ADDR_W] = addr_q;
        end
    endgenerate

endmodule
