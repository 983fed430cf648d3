// Update table of emp_sched. It holds the start address and domain of every
// UPD row between its grant and its free, and tells the selection which UPD
// candidates may go. A new UPD candidate is looked up against the table on one
// shared port, a grant blocks every other candidate of the same row, and a free
// releases every candidate blocked on the freed row. Grants and frees reach the
// table a cycle or two after they happen, and the lookup also compares against
// the grant still on its way, so no row is ever missed in between.
module emp_sched_upd (
    clk,
    rst_n,
    cand_upd,
    cand_new,
    cand_addr,
    grant_row_dom,
    wr_ent_free_valid,
    wr_ent_free_idx,
    rob_ent_free_valid,
    rob_ent_free_idx,
    hz_clear,
    hz_wait,
    alloc_ent,
    ent_free_valid,
    ent_free_domain,
    ent_free2_valid,
    ent_free2_domain
);

    `include "emp_defs.vh"

    localparam WORD_ADDR_W = ADDR_W - 2;

    input wire clk;
    input wire rst_n;

    // Registered candidates and this cycle's row grant
    input wire [NUM_DOMAINS-1:0] cand_upd;
    input wire [NUM_DOMAINS-1:0] cand_new;
    input wire [NUM_DOMAINS*WORD_ADDR_W-1:0] cand_addr;
    input wire [NUM_DOMAINS-1:0] grant_row_dom;

    // Entry frees
    input wire wr_ent_free_valid;
    input wire [ENT_W-1:0] wr_ent_free_idx;
    input wire rob_ent_free_valid;
    input wire [ENT_W-1:0] rob_ent_free_idx;

    // Hazard state per domain
    output wire [NUM_DOMAINS-1:0] hz_clear;
    output wire [NUM_DOMAINS-1:0] hz_wait;

    // Entry for the next UPD grant
    output reg [ENT_W-1:0] alloc_ent;

    // Returns for the entry counters
    output reg ent_free_valid;
    output reg [DOMAIN_W-1:0] ent_free_domain;
    output reg ent_free2_valid;
    output reg [DOMAIN_W-1:0] ent_free2_domain;

    localparam [NUM_ENTS-1:0] ONE_ENT = 1;

    integer d;
    integer e;
    genvar gd;
    genvar ge;

    // ------------------------------------------------------------------
    // Grant capture

    wire [NUM_DOMAINS-1:0] grant_upd_dom = grant_row_dom & cand_upd;
    reg                    grant_q;
    reg  [DOMAIN_W-1:0]    grant_domain_q;
    reg  [ENT_W-1:0]       grant_ent_q;
    reg  [WORD_ADDR_W-1:0] grant_addr_q;
    reg  [DOMAIN_W-1:0]    grant_domain;
    reg  [WORD_ADDR_W-1:0] grant_addr;

    always @* begin
        grant_domain = {DOMAIN_W{1'b0}};
        grant_addr   = {WORD_ADDR_W{1'b0}};
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
            if (grant_upd_dom[d]) begin
                grant_domain = grant_domain | d[DOMAIN_W-1:0];
                grant_addr   = grant_addr | cand_addr[d*WORD_ADDR_W+:WORD_ADDR_W];
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            grant_q <= 1'b0;
        end else begin
            grant_q <= |grant_upd_dom;
        end
    end

    always @(posedge clk) begin
        if (|grant_upd_dom) begin
            grant_domain_q <= grant_domain;
            grant_ent_q    <= alloc_ent;
            grant_addr_q   <= grant_addr;
        end
    end

    // ------------------------------------------------------------------
    // Free capture

    // A free is registered, then reads its entry's domain and address while
    // the entry's valid bit clears, and is counted and compared one cycle
    // after that
    reg                    free_a_q;
    reg  [ENT_W-1:0]       free_a_idx_q;
    reg                    free_b_q;
    reg  [ENT_W-1:0]       free_b_idx_q;
    reg  [WORD_ADDR_W-1:0] free_a_addr_q;
    reg  [WORD_ADDR_W-1:0] free_b_addr_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            free_a_q     <= 1'b0;
            free_a_idx_q <= {ENT_W{1'b0}};
            free_b_q     <= 1'b0;
            free_b_idx_q <= {ENT_W{1'b0}};
        end else begin
            free_a_q     <= wr_ent_free_valid;
            free_a_idx_q <= wr_ent_free_idx;
            free_b_q     <= rob_ent_free_valid;
            free_b_idx_q <= rob_ent_free_idx;
        end
    end

    // ------------------------------------------------------------------
    // Table

    // The addresses sit in one flop per entry and are read through a net
    // array. Held as one array variable, the 5,888 bits would be inferred as
    // a memory, which the synthesis flow refuses above 4,096 bits.
    reg  [NUM_ENTS-1:0]    ent_valid;
    wire [WORD_ADDR_W-1:0] ent_addr   [0:NUM_ENTS-1];
    reg  [DOMAIN_W-1:0]    ent_domain [0:NUM_ENTS-1];

    wire [NUM_ENTS-1:0] grant_ent_hot = grant_q ? (ONE_ENT << grant_ent_q) : {NUM_ENTS{1'b0}};
    wire [NUM_ENTS-1:0] free_a_hot = free_a_q ? (ONE_ENT << free_a_idx_q) : {NUM_ENTS{1'b0}};
    wire [NUM_ENTS-1:0] free_b_hot = free_b_q ? (ONE_ENT << free_b_idx_q) : {NUM_ENTS{1'b0}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ent_valid <= {NUM_ENTS{1'b0}};
        end else begin
            ent_valid <= (ent_valid | grant_ent_hot) & ~free_a_hot & ~free_b_hot;
        end
    end

    generate
        for (ge = 0; ge < NUM_ENTS; ge = ge + 1) begin : g_ent
            reg [WORD_ADDR_W-1:0] addr_q;

            always @(posedge clk) begin
                if (grant_ent_hot[ge]) begin
                    addr_q         <= grant_addr_q;
                    ent_domain[ge] <= grant_domain_q;
                end
            end

            assign ent_addr[ge] = addr_q;
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ent_free_valid   <= 1'b0;
            ent_free_domain  <= {DOMAIN_W{1'b0}};
            ent_free2_valid  <= 1'b0;
            ent_free2_domain <= {DOMAIN_W{1'b0}};
        end else begin
            ent_free_valid  <= free_a_q;
            ent_free2_valid <= free_b_q;

            // Loaded only on a free, because entries never written hold X
            if (free_a_q) begin
                ent_free_domain <= ent_domain[free_a_idx_q];
            end
            if (free_b_q) begin
                ent_free2_domain <= ent_domain[free_b_idx_q];
            end
        end
    end

    always @(posedge clk) begin
        free_a_addr_q <= ent_addr[free_a_idx_q];
        free_b_addr_q <= ent_addr[free_b_idx_q];
    end

    // Lowest entry that is neither valid nor being written
    wire [NUM_ENTS-1:0] ent_open = ~ent_valid & ~grant_ent_hot;

    always @* begin
        alloc_ent = {ENT_W{1'b0}};
        for (e = NUM_ENTS - 1; e >= 0; e = e - 1) begin
            if (ent_open[e]) begin
                alloc_ent = e[ENT_W-1:0];
            end
        end
    end

    // ------------------------------------------------------------------
    // Lookup port

    wire [NUM_DOMAINS-1:0] hz_clear_q;
    wire [NUM_DOMAINS-1:0] hz_block_q;
    reg  [NUM_DOMAINS-1:0] look_mask;

    wire [NUM_DOMAINS-1:0] look_req    = cand_upd & (cand_new | ~(hz_clear_q | hz_block_q));
    wire [NUM_DOMAINS-1:0] look_masked = look_req & look_mask;
    wire [NUM_DOMAINS-1:0] look_pick   = (|look_masked) ? (look_masked & (~look_masked + 1'b1)) :
                                                          (look_req & (~look_req + 1'b1));
    reg  [WORD_ADDR_W-1:0] look_addr;

    always @* begin
        look_addr = {WORD_ADDR_W{1'b0}};
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
            if (look_pick[d]) begin
                look_addr = look_addr | cand_addr[d*WORD_ADDR_W+:WORD_ADDR_W];
            end
        end
    end

    wire [NUM_ENTS-1:0] look_match;

    generate
        for (ge = 0; ge < NUM_ENTS; ge = ge + 1) begin : g_look
            assign look_match[ge] = ent_valid[ge] && (ent_addr[ge] == look_addr);
        end
    endgenerate

    // The grant of the cycle before is not in the table yet
    wire look_hit = (|look_match) || (grant_q && (grant_addr_q == look_addr));

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            look_mask <= {NUM_DOMAINS{1'b1}};
        end else if (|look_req) begin
            look_mask <= ~((look_pick << 1) - 1'b1) & ~look_pick;
        end
    end

    // ------------------------------------------------------------------
    // Grant and free compares

    // Candidates are compared in pairs ahead of the grant, which then only
    // selects a row of the matrix
    wire [NUM_DOMAINS*NUM_DOMAINS-1:0] same_row;

    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_pair_row
            genvar go;
            for (go = 0; go < NUM_DOMAINS; go = go + 1) begin : g_pair
                if (go == gd) begin : g_self
                    assign same_row[gd*NUM_DOMAINS+go] = 1'b0;
                end else if (go < gd) begin : g_mirror
                    assign same_row[gd*NUM_DOMAINS+go] = same_row[go*NUM_DOMAINS+gd];
                end else begin : g_compare
                    assign same_row[gd*NUM_DOMAINS+go] = cand_upd[gd] && cand_upd[go] &&
                        (cand_addr[gd*WORD_ADDR_W+:WORD_ADDR_W] == cand_addr[go*WORD_ADDR_W+:WORD_ADDR_W]);
                end
            end
        end
    endgenerate

    generate
        for (gd = 0; gd < NUM_DOMAINS; gd = gd + 1) begin : g_hazard
            wire [WORD_ADDR_W-1:0] addr = cand_addr[gd*WORD_ADDR_W+:WORD_ADDR_W];
            wire blocked_by_grant = |(grant_upd_dom & same_row[gd*NUM_DOMAINS+:NUM_DOMAINS]);
            wire released = (ent_free_valid && (free_a_addr_q == addr)) ||
                            (ent_free2_valid && (free_b_addr_q == addr));
            wire looking = cand_new[gd] || !(hz_clear_q[gd] || hz_block_q[gd]);
            reg  block_next;
            reg  clear_next;
            reg  clear_q;
            reg  block_q;

            // A new block wins over a release, because the row was granted again
            always @* begin
                if (!cand_upd[gd]) begin
                    block_next = 1'b0;
                    clear_next = 1'b0;
                end else if (looking) begin
                    block_next = blocked_by_grant || (look_pick[gd] && look_hit);
                    clear_next = look_pick[gd] && !block_next;
                end else if (hz_block_q[gd]) begin
                    block_next = blocked_by_grant || !released;
                    clear_next = !block_next;
                end else begin
                    block_next = blocked_by_grant;
                    clear_next = !blocked_by_grant;
                end
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    clear_q <= 1'b0;
                    block_q <= 1'b0;
                end else begin
                    clear_q <= clear_next;
                    block_q <= block_next;
                end
            end

            assign hz_clear_q[gd] = clear_q;
            assign hz_block_q[gd] = block_q;

            assign hz_clear[gd] = !cand_upd[gd] || (!cand_new[gd] && hz_clear_q[gd]);
        end
    endgenerate

    assign hz_wait = look_req;

endmodule
