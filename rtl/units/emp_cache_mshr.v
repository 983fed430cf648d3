// MSHR file of the row cache with its waiter lists, fill buffer and fill
// engine. A fill beat is written to the MSHR's fill buffer word and the MSHR
// joins a queue; the engine then takes one MSHR at a time, hands the line to
// the install port and walks its merged waiters one per cycle, replaying the
// line, writing an error or re-issuing an uncached read, before it frees the
// entry. An entry takes no waiter after its fill has arrived.
module emp_cache_mshr (
    clk,
    rst_n,
    regs_d_way_mask,
    s1_laddr,
    cam_match,
    cam_accept,
    cam_accept_id,
    cam_accept_index,
    free_any,
    free_id,
    alloc_valid,
    alloc_id,
    merge_valid,
    merge_id,
    merge_index,
    s1_domain,
    s1_jslot,
    s1_line,
    s1_row,
    rob_fill_valid,
    rob_fill_mshr,
    rob_fill_err,
    rob_fill_data,
    mark_index,
    mark_laddr,
    mark_busy,
    mark_valid,
    mark_id,
    inst_req,
    inst_laddr,
    inst_mask,
    inst_data,
    inst_done,
    inst_freeze,
    inst_load,
    inst_load_set,
    s1_fire,
    s2_write,
    outq_room_engine,
    rd_room,
    engine_hold,
    eng_wr_valid,
    eng_wr_domain,
    eng_wr_line,
    eng_wr_row,
    eng_wr_err,
    eng_wr_data,
    eng_rd_valid,
    eng_rd_domain,
    eng_rd_laddr,
    eng_rd_line,
    eng_rd_row
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    input wire [NUM_DOMAINS*CACHE_WAYS-1:0] regs_d_way_mask;

    // Search by the stage 1 line address
    input wire [LINE_ADDR_W-1:0] s1_laddr;
    output wire cam_match;
    output wire cam_accept;
    output reg [MSHR_W-1:0] cam_accept_id;
    output reg [WAITER_W-1:0] cam_accept_index;
    output reg free_any;
    output reg [MSHR_W-1:0] free_id;

    // Allocation and merge from stage 1
    input wire alloc_valid;
    input wire [MSHR_W-1:0] alloc_id;
    input wire merge_valid;
    input wire [MSHR_W-1:0] merge_id;
    input wire [WAITER_W-1:0] merge_index;
    input wire [DOMAIN_W-1:0] s1_domain;
    input wire [JSLOT_W-1:0] s1_jslot;
    input wire [LINE_ID_W-1:0] s1_line;
    input wire [LINE_ID_W-1:0] s1_row;

    // Fill beats from emp_rob
    input wire rob_fill_valid;
    input wire [MSHR_W-1:0] rob_fill_mshr;
    input wire rob_fill_err;
    input wire [LINE_BITS-1:0] rob_fill_data;

    // Invalidation marks
    input wire [MSHR_W-1:0] mark_index;
    output wire [LINE_ADDR_W-1:0] mark_laddr;
    output wire mark_busy;
    input wire mark_valid;
    input wire [MSHR_W-1:0] mark_id;

    // Install port
    output wire inst_req;
    output wire [LINE_ADDR_W-1:0] inst_laddr;
    output wire [CACHE_WAYS-1:0] inst_mask;
    output wire [LINE_BITS-1:0] inst_data;
    input wire inst_done;
    input wire inst_freeze;
    output wire inst_load;
    output wire [SET_W-1:0] inst_load_set;

    // Shared ports of the lookup pipeline
    input wire s1_fire;
    input wire s2_write;
    input wire [NUM_DOMAINS-1:0] outq_room_engine;
    input wire rd_room;
    output reg engine_hold;

    // Replays and error writes
    output wire eng_wr_valid;
    output wire [DOMAIN_W-1:0] eng_wr_domain;
    output wire [LINE_ID_W-1:0] eng_wr_line;
    output wire [LINE_ID_W-1:0] eng_wr_row;
    output wire eng_wr_err;
    output wire [LINE_BITS-1:0] eng_wr_data;

    // Uncached re-issue after a failed fill
    output wire eng_rd_valid;
    output wire [DOMAIN_W-1:0] eng_rd_domain;
    output wire [LINE_ADDR_W-1:0] eng_rd_laddr;
    output wire [LINE_ID_W-1:0] eng_rd_line;
    output wire [LINE_ID_W-1:0] eng_rd_row;

    localparam WCOUNT_W = WAITER_W + 1;
    localparam WAITER_REC = DOMAIN_W + JSLOT_W + 2 * LINE_ID_W;
    localparam SLOT_ADDR_W = MSHR_W + WAITER_W;
    localparam RQ_CNT_W = MSHR_W + 1;

    genvar g;

    // Lowest set bit and whether any is set, as a tree of pairs. Each pass
    // joins neighbouring nodes in place, so the loop unrolls to log2(N)
    // levels rather than a chain.
    function [MSHR_W:0] lowest;
        input [NUM_MSHRS-1:0] req;
        reg   [NUM_MSHRS-1:0] node_valid;
        reg   [NUM_MSHRS*MSHR_W-1:0] node_index;
        integer level;
        integer k;
        begin
            node_valid = req;
            node_index = {(NUM_MSHRS*MSHR_W){1'b0}};
            for (level = 0; level < MSHR_W; level = level + 1) begin
                for (k = 0; k < (NUM_MSHRS >> (level + 1)); k = k + 1) begin
                    node_index[k*MSHR_W +: MSHR_W] =
                        node_valid[2*k] ? node_index[2*k*MSHR_W +: MSHR_W] :
                                          (node_index[(2*k+1)*MSHR_W +: MSHR_W] | ({{(MSHR_W-1){1'b0}}, 1'b1} << level));
                    node_valid[k] = node_valid[2*k] || node_valid[2*k+1];
                end
            end
            lowest = {node_valid[0], node_index[MSHR_W-1:0]};
        end
    endfunction

    // Entry state

    reg [NUM_MSHRS-1:0]             busy;
    reg [NUM_MSHRS-1:0]             filled;
    reg [NUM_MSHRS-1:0]             marked;
    reg [NUM_MSHRS-1:0]             failed;
    reg [NUM_MSHRS-1:0]             installed;
    reg [NUM_MSHRS*WCOUNT_W-1:0]     count;
    reg [NUM_MSHRS*LINE_ADDR_W-1:0] laddr;
    reg [NUM_MSHRS*DOMAIN_W-1:0]    owner_domain;
    reg [NUM_MSHRS*JSLOT_W-1:0]     owner_jslot;

    // Search
    // An installed entry is left out, because from the next cycle on its
    // line hits in the tags. A filled entry still matches until then, so the
    // line never gets a second MSHR.
    wire [NUM_MSHRS-1:0] match;
    wire [NUM_MSHRS-1:0] accept;

    generate
        for (g = 0; g < NUM_MSHRS; g = g + 1) begin : g_cam
            assign match[g]  = busy[g] && !installed[g] && (laddr[g*LINE_ADDR_W +: LINE_ADDR_W] == s1_laddr);
            assign accept[g] = match[g] && !filled[g] && !marked[g] &&
                               (count[g*WCOUNT_W +: WCOUNT_W] != MSHR_WAITERS[WCOUNT_W-1:0]);
        end
    endgenerate

    assign cam_match  = |match;
    assign cam_accept = |accept;

    // At most one entry accepts, so the pick is an OR of the matches
    always @(*) begin : b_cam_pick
        integer i;

        cam_accept_id    = {MSHR_W{1'b0}};
        cam_accept_index = {WAITER_W{1'b0}};
        for (i = 0; i < NUM_MSHRS; i = i + 1) begin
            if (accept[i]) begin
                cam_accept_id    = cam_accept_id | i[MSHR_W-1:0];
                cam_accept_index = cam_accept_index | count[i*WCOUNT_W +: WAITER_W];
            end
        end
    end

    // Free entry pick
    // The next free entry is chosen a cycle ahead from the busy flops. When
    // stage 1 takes the current pick we load the lowest free entry other
    // than it, so the pick never lags an allocation. An entry freed in this
    // cycle is seen one cycle later.
    wire [NUM_MSHRS-1:0] idle        = ~busy;
    wire [NUM_MSHRS-1:0] idle_others = idle & ~({{(NUM_MSHRS-1){1'b0}}, 1'b1} << free_id);
    wire [MSHR_W:0]      first = lowest(idle);
    wire [MSHR_W:0]      other = lowest(idle_others);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            free_any <= 1'b0;
            free_id  <= {MSHR_W{1'b0}};
        end else if (alloc_valid) begin
            {free_any, free_id} <= other;
        end else begin
            {free_any, free_id} <= first;
        end
    end

    assign mark_laddr = laddr[mark_index*LINE_ADDR_W +: LINE_ADDR_W];
    assign mark_busy  = busy[mark_index];

    // Fill queue, one entry per MSHR at most

    wire              rq_valid;
    wire [MSHR_W-1:0] rq_mshr;
    wire              rq_pop;
    wire              rq_in_ready;
    wire [RQ_CNT_W-1:0] rq_count;

    emp_cache_queue #(
        .WIDTH(MSHR_W),
        .DEPTH(NUM_MSHRS),
        .CNT_W(RQ_CNT_W)
    ) u_fill_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rob_fill_valid),
        .in_ready (rq_in_ready),
        .in_data  (rob_fill_mshr),
        .out_valid(rq_valid),
        .out_ready(rq_pop),
        .out_data (rq_mshr),
        .count    (rq_count)
    );

    // Engine, stage E0 issues one item a cycle and stage E1 carries it out.
    // An MSHR's items are its head (install) and then each merged waiter, and
    // the last of them frees the entry. The fill buffer is read once at the
    // head and holds its word for the waiters behind it.

    reg                    cur_valid;
    reg  [MSHR_W-1:0]      cur_mshr;
    reg  [WCOUNT_W-1:0]    cur_next;
    reg  [WCOUNT_W-1:0]    cur_count;

    reg                    e1_valid;
    reg                    e1_head;
    reg                    e1_last;
    reg  [MSHR_W-1:0]      e1_mshr;
    reg  [LINE_ADDR_W-1:0] e1_laddr;
    reg  [JSLOT_W-1:0]     e1_owner_jslot;
    reg  [CACHE_WAYS-1:0]  e1_mask;
    reg                    e1_failed;

    wire                   e1_done;
    wire                   e1_advance = !e1_valid || e1_done;

    wire [WCOUNT_W-1:0]    rq_count_of = count[rq_mshr*WCOUNT_W +: WCOUNT_W];
    wire [DOMAIN_W-1:0]    rq_owner = owner_domain[rq_mshr*DOMAIN_W +: DOMAIN_W];
    wire                   cur_last = (cur_next + 1'b1 == cur_count);

    wire issue_head   = e1_advance && !cur_valid && rq_valid;
    wire issue_waiter = e1_advance && cur_valid;

    assign rq_pop = issue_head;

    // The lookup pipeline keeps a copy of the install set's state, loaded
    // with each head
    assign inst_load     = issue_head;
    assign inst_load_set = laddr[rq_mshr*LINE_ADDR_W +: SET_W];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cur_valid <= 1'b0;
            cur_mshr  <= {MSHR_W{1'b0}};
            cur_next  <= {WCOUNT_W{1'b0}};
            cur_count <= {WCOUNT_W{1'b0}};
            e1_valid  <= 1'b0;
            e1_head   <= 1'b0;
            e1_last   <= 1'b0;
            e1_mshr   <= {MSHR_W{1'b0}};
            e1_failed <= 1'b0;
        end else begin
            if (issue_head) begin
                cur_valid <= (rq_count_of != {{(WCOUNT_W-1){1'b0}}, 1'b1});
                cur_mshr  <= rq_mshr;
                cur_next  <= {{(WCOUNT_W-1){1'b0}}, 1'b1};
                cur_count <= rq_count_of;
                e1_head   <= 1'b1;
                e1_last   <= (rq_count_of == {{(WCOUNT_W-1){1'b0}}, 1'b1});
                e1_mshr   <= rq_mshr;
                e1_failed <= failed[rq_mshr];
            end else if (issue_waiter) begin
                if (cur_last) begin
                    cur_valid <= 1'b0;
                end
                cur_next <= cur_next + 1'b1;
                e1_head  <= 1'b0;
                e1_last  <= cur_last;
            end
            if (e1_advance) begin
                e1_valid <= issue_head || issue_waiter;
            end
        end
    end

    always @(posedge clk) begin
        if (issue_head) begin
            e1_laddr       <= laddr[rq_mshr*LINE_ADDR_W +: LINE_ADDR_W];
            e1_owner_jslot <= owner_jslot[rq_mshr*JSLOT_W +: JSLOT_W];
            e1_mask        <= regs_d_way_mask[rq_owner*CACHE_WAYS +: CACHE_WAYS];
        end
    end

    // Fill buffer and waiter lists

    wire [LINE_BITS-1:0]  fill_rdata;
    wire [WAITER_REC-1:0] waiter_rdata;

    emp_ram_1r1w #(
        .WIDTH (LINE_BITS),
        .DEPTH (NUM_MSHRS),
        .ADDR_W(MSHR_W)
    ) u_fill_ram (
        .clk  (clk),
        .re   (issue_head),
        .raddr(rq_mshr),
        .rdata(fill_rdata),
        .we   (rob_fill_valid),
        .waddr(rob_fill_mshr),
        .wdata(rob_fill_data)
    );

    emp_ram_1r1w #(
        .WIDTH (WAITER_REC),
        .DEPTH (NUM_MSHRS * MSHR_WAITERS),
        .ADDR_W(SLOT_ADDR_W)
    ) u_waiter_ram (
        .clk  (clk),
        .re   (issue_waiter),
        .raddr({cur_mshr, cur_next[WAITER_W-1:0]}),
        .rdata(waiter_rdata),
        .we   (merge_valid),
        .waddr({merge_id, merge_index}),
        .wdata({s1_domain, s1_jslot, s1_line, s1_row})
    );

    // Stage E1

    wire [DOMAIN_W-1:0]  w_domain;
    wire [JSLOT_W-1:0]   w_jslot;
    wire [LINE_ID_W-1:0] w_line;
    wire [LINE_ID_W-1:0] w_row;

    assign {w_domain, w_jslot, w_line, w_row} = waiter_rdata;

    wire at_head     = e1_valid && e1_head;
    wire at_waiter   = e1_valid && !e1_head;

    // Install at the head. A marked or failed fill is never installed, and
    // the sweep freezes installs while its marks are on their way.
    wire head_inst   = at_head && !e1_failed && !marked[e1_mshr] && (e1_mask != {CACHE_WAYS{1'b0}});

    assign inst_req   = head_inst && !inst_freeze;
    assign inst_laddr = e1_laddr;
    assign inst_mask  = e1_mask;
    assign inst_data  = fill_rdata;

    // Waiters of the allocating job share its error, the others read alone
    wire w_error     = e1_failed && (w_jslot == e1_owner_jslot);
    wire w_reissue   = e1_failed && !w_error;
    wire w_write_ok  = !s2_write && outq_room_engine[w_domain];
    wire w_read_ok   = !s1_fire && rd_room;

    assign eng_wr_valid  = at_waiter && !w_reissue && w_write_ok;
    assign eng_wr_domain = w_domain;
    assign eng_wr_line   = w_line;
    assign eng_wr_row    = w_row;
    assign eng_wr_err    = w_error;
    assign eng_wr_data   = fill_rdata;

    assign eng_rd_valid  = at_waiter && w_reissue && w_read_ok;
    assign eng_rd_domain = w_domain;
    assign eng_rd_laddr  = e1_laddr;
    assign eng_rd_line   = w_line;
    assign eng_rd_row    = w_row;

    assign e1_done = (at_head && !(head_inst && inst_freeze)) || eng_wr_valid || eng_rd_valid;

    wire free_now = e1_valid && e1_done && e1_last;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            engine_hold <= 1'b0;
        end else begin
            engine_hold <= (at_waiter && !w_reissue && s2_write && outq_room_engine[w_domain]) ||
                           (at_waiter && w_reissue && s1_fire && rd_room);
        end
    end

    // Entry updates

    generate
        for (g = 0; g < NUM_MSHRS; g = g + 1) begin : g_entry
            wire [MSHR_W-1:0] id = g;
            wire              alloc_here = alloc_valid && (alloc_id == id);
            wire              alloc_next = free_any && (free_id == id);
            wire              merge_here = merge_valid && (merge_id == id);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    busy[g]                       <= 1'b0;
                    filled[g]                     <= 1'b0;
                    marked[g]                     <= 1'b0;
                    failed[g]                     <= 1'b0;
                    installed[g]                  <= 1'b0;
                    count[g*WCOUNT_W +: WCOUNT_W]   <= {WCOUNT_W{1'b0}};
                end else if (alloc_here) begin
                    busy[g]                       <= 1'b1;
                    filled[g]                     <= 1'b0;
                    marked[g]                     <= 1'b0;
                    failed[g]                     <= 1'b0;
                    installed[g]                  <= 1'b0;
                    count[g*WCOUNT_W +: WCOUNT_W]   <= {{(WCOUNT_W-1){1'b0}}, 1'b1};
                end else begin
                    if (free_now && e1_mshr == id) begin
                        busy[g] <= 1'b0;
                    end
                    if (mark_valid && mark_id == id && busy[g]) begin
                        marked[g] <= 1'b1;
                    end
                    if (rob_fill_valid && rob_fill_mshr == id) begin
                        filled[g] <= 1'b1;
                        failed[g] <= rob_fill_err;
                    end
                    if (inst_done && e1_mshr == id) begin
                        installed[g] <= 1'b1;
                    end
                    if (merge_here) begin
                        count[g*WCOUNT_W+:WCOUNT_W] <= count[g*WCOUNT_W+:WCOUNT_W] + 1'b1;
                    end
                end
            end

            // The free entry takes the stage 1 line and owner in every cycle,
            // so that an allocation needs no late enable. A free entry's
            // record is never used.
            always @(posedge clk) begin
                if (alloc_next) begin
                    laddr[g*LINE_ADDR_W +: LINE_ADDR_W]  <= s1_laddr;
                    owner_domain[g*DOMAIN_W +: DOMAIN_W] <= s1_domain;
                    owner_jslot[g*JSLOT_W +: JSLOT_W]    <= s1_jslot;
                end
            end
        end
    endgenerate

endmodule
