// Row cache lookup pipeline and line store. Stage 0 reads the four tag RAMs,
// stage 1 compares them against the valid flops and the MSHR table and picks
// hit, merge, allocate or uncached, and stage 2 moves hit data from the way's
// data RAM into the output queue. A lookup that arrives while stage 1 holds
// waits in a one-entry buffer, so the ready to emp_rob comes from flops.
// Lookups, held lookups and the invalidation walk share the tag RAMs' read
// port, and installs write tags and data without taking a lookup cycle.
module emp_cache_lookup (
    clk,
    rst_n,
    rob_lookup_valid,
    cache_lookup_ready,
    rob_lookup_domain,
    rob_lookup_jslot,
    rob_lookup_slot,
    rob_lookup_laddr,
    rob_lookup_line,
    rob_lookup_row,
    regs_d_way_mask,
    inval_now,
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
    rd_room,
    s1_fire,
    s1_rd_valid,
    s1_rd_fill,
    outq_room_lookup,
    s1_reserve,
    s2_write,
    s2_domain,
    s2_line,
    s2_row,
    s2_data,
    engine_hold,
    inst_req,
    inst_laddr,
    inst_mask,
    inst_data,
    inst_done,
    inst_load,
    inst_load_set,
    walk_valid,
    walk_set,
    walk_lo,
    walk_hi,
    walk_take
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Lookups from emp_rob
    input wire rob_lookup_valid;
    output wire cache_lookup_ready;
    input wire [DOMAIN_W-1:0] rob_lookup_domain;
    input wire [JSLOT_W-1:0] rob_lookup_jslot;
    input wire [SLOT_W-1:0] rob_lookup_slot;
    input wire [LINE_ADDR_W-1:0] rob_lookup_laddr;
    input wire [LINE_ID_W-1:0] rob_lookup_line;
    input wire [LINE_ID_W-1:0] rob_lookup_row;

    input wire [NUM_DOMAINS*CACHE_WAYS-1:0] regs_d_way_mask;
    input wire [NUM_SLOTS-1:0] inval_now;

    // MSHR table, searched with the stage 1 line address
    output wire [LINE_ADDR_W-1:0] s1_laddr;
    input wire cam_match;
    input wire cam_accept;
    input wire [MSHR_W-1:0] cam_accept_id;
    input wire [WAITER_W-1:0] cam_accept_index;
    input wire free_any;
    input wire [MSHR_W-1:0] free_id;

    output wire alloc_valid;
    output wire [MSHR_W-1:0] alloc_id;
    output wire merge_valid;
    output wire [MSHR_W-1:0] merge_id;
    output wire [WAITER_W-1:0] merge_index;
    output wire [DOMAIN_W-1:0] s1_domain;
    output wire [JSLOT_W-1:0] s1_jslot;
    output wire [LINE_ID_W-1:0] s1_line;
    output wire [LINE_ID_W-1:0] s1_row;

    // Reads for emp_rob
    input wire rd_room;
    output wire s1_fire;
    output wire s1_rd_valid;
    output wire s1_rd_fill;

    // Output queues
    input wire [NUM_DOMAINS-1:0] outq_room_lookup;
    output wire s1_reserve;
    output reg s2_write;
    output reg [DOMAIN_W-1:0] s2_domain;
    output reg [LINE_ID_W-1:0] s2_line;
    output reg [LINE_ID_W-1:0] s2_row;
    output wire [LINE_BITS-1:0] s2_data;

    input wire engine_hold;

    // Install of a fill
    input wire inst_req;
    input wire [LINE_ADDR_W-1:0] inst_laddr;
    input wire [CACHE_WAYS-1:0] inst_mask;
    input wire [LINE_BITS-1:0] inst_data;
    output wire inst_done;
    input wire inst_load;
    input wire [SET_W-1:0] inst_load_set;

    // Invalidation walk
    input wire walk_valid;
    input wire [SET_W-1:0] walk_set;
    input wire [LINE_ADDR_W-1:0] walk_lo;
    input wire [ADDR_W-1:0] walk_hi;
    output wire walk_take;

    localparam LRU_W = 6;
    localparam HI_W = ADDR_W;

    genvar g;

    // LRU order
    // One bit per pair of ways (01, 02, 03, 12, 13, 23), set when the lower
    // way was used more recently than the higher one.
    function [LRU_W-1:0] lru_touch;
        input [LRU_W-1:0] lru;
        input [WAY_W-1:0] way;
        begin
            lru_touch = lru;
            case (way)
                2'd0: begin
                    lru_touch[0] = 1'b1;
                    lru_touch[1] = 1'b1;
                    lru_touch[2] = 1'b1;
                end
                2'd1: begin
                    lru_touch[0] = 1'b0;
                    lru_touch[3] = 1'b1;
                    lru_touch[4] = 1'b1;
                end
                2'd2: begin
                    lru_touch[1] = 1'b0;
                    lru_touch[3] = 1'b0;
                    lru_touch[5] = 1'b1;
                end
                default: begin
                    lru_touch[2] = 1'b0;
                    lru_touch[4] = 1'b0;
                    lru_touch[5] = 1'b0;
                end
            endcase
        end
    endfunction

    // The allowed way that every other allowed way was used after
    function [CACHE_WAYS-1:0] lru_oldest;
        input [LRU_W-1:0] lru;
        input [CACHE_WAYS-1:0] mask;
        begin
            lru_oldest[0] = mask[0] && (!mask[1] || !lru[0]) && (!mask[2] || !lru[1]) && (!mask[3] || !lru[2]);
            lru_oldest[1] = mask[1] && (!mask[0] || lru[0]) && (!mask[2] || !lru[3]) && (!mask[3] || !lru[4]);
            lru_oldest[2] = mask[2] && (!mask[0] || lru[1]) && (!mask[1] || lru[3]) && (!mask[3] || !lru[5]);
            lru_oldest[3] = mask[3] && (!mask[0] || lru[2]) && (!mask[1] || lru[4]) && (!mask[2] || lru[5]);
        end
    endfunction

    // Out of reset one cycle after rst_n rises
    reg running;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
        end else begin
            running <= 1'b1;
        end
    end

    // Stage 2 registers of a hit
    reg  [WAY_W-1:0]       s2_way;
    reg  [SET_W-1:0]       s2_set;

    // Stage 1 registers

    reg                    s1_valid;
    reg  [DOMAIN_W-1:0]    s1_domain_q;
    reg  [JSLOT_W-1:0]     s1_jslot_q;
    reg  [NUM_SLOTS-1:0]   s1_slot_sel;
    reg  [LINE_ADDR_W-1:0] s1_laddr_q;
    reg  [LINE_ID_W-1:0]   s1_line_q;
    reg  [LINE_ID_W-1:0]   s1_row_q;

    wire [SET_W-1:0]       s1_set = s1_laddr_q[SET_W-1:0];
    wire [CACHE_TAG_W-1:0] s1_tag = s1_laddr_q[LINE_ADDR_W-1:SET_W];

    // Stage 1 goes ahead only when every place its outcome can go has room,
    // its tags were read in the previous cycle, and no install takes the data
    // RAM of the way it hits. It also yields one cycle to the fill engine
    // after the engine lost a shared port to it, so neither side starves.
    reg  s1_tags_ok;
    wire s1_conflict;
    wire walk_force;

    assign s1_fire = s1_valid && s1_tags_ok && outq_room_lookup[s1_domain_q] && rd_room && !engine_hold && !s1_conflict;

    wire s1_stall = s1_valid && !s1_fire;

    // Hold buffer
    // The stage 1 decision never reaches cache_lookup_ready, because that
    // ready feeds the allocator of emp_rob and from there the scheduler's
    // grant. A lookup taken while stage 1 holds waits here instead, and the
    // ready is low while it does.
    reg                    hold_valid;
    reg  [DOMAIN_W-1:0]    hold_domain;
    reg  [JSLOT_W-1:0]     hold_jslot;
    reg  [SLOT_W-1:0]      hold_slot;
    reg  [LINE_ADDR_W-1:0] hold_laddr;
    reg  [LINE_ID_W-1:0]   hold_line;
    reg  [LINE_ID_W-1:0]   hold_row;

    assign cache_lookup_ready = running && !hold_valid && !walk_force;

    wire lookup_take = rob_lookup_valid && cache_lookup_ready;
    wire s1_incoming = hold_valid || lookup_take;
    wire s1_load     = !s1_stall && s1_incoming;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid   <= 1'b0;
            hold_valid <= 1'b0;
        end else begin
            if (!s1_stall) begin
                s1_valid <= s1_incoming;
            end
            hold_valid <= s1_stall && s1_incoming;
        end
    end

    // The empty buffer and a stage 1 that does not hold take the offered
    // fields in every cycle, so their enables do not wait for the stage 1
    // decision. Fields taken without a lookup are never used.
    wire [SLOT_ID_W-1:0] next_slot_id = hold_valid ? {hold_domain, hold_slot} : {rob_lookup_domain, rob_lookup_slot};

    always @(posedge clk) begin
        if (!hold_valid) begin
            hold_domain <= rob_lookup_domain;
            hold_jslot  <= rob_lookup_jslot;
            hold_slot   <= rob_lookup_slot;
            hold_laddr  <= rob_lookup_laddr;
            hold_line   <= rob_lookup_line;
            hold_row    <= rob_lookup_row;
        end
        if (!s1_stall) begin
            s1_domain_q <= hold_valid ? hold_domain : rob_lookup_domain;
            s1_jslot_q  <= hold_valid ? hold_jslot : rob_lookup_jslot;
            s1_slot_sel <= {{(NUM_SLOTS - 1) {1'b0}}, 1'b1} << next_slot_id;
            s1_laddr_q  <= hold_valid ? hold_laddr : rob_lookup_laddr;
            s1_line_q   <= hold_valid ? hold_line : rob_lookup_line;
            s1_row_q    <= hold_valid ? hold_row : rob_lookup_row;
        end
    end

    // Tag read port
    // A stalled lookup reads its set again every cycle, so the tags it
    // decides on are never more than one install old. The walk takes the
    // port in idle cycles, and after three cycles without one it takes the
    // fourth whatever stage 1 does, so a sweep always moves on. A lookup that
    // enters stage 1 in a cycle the walk takes finds its tags stale and
    // holds once to read them.
    reg [1:0] walk_wait;

    wire [SET_W-1:0] next_set = hold_valid ? hold_laddr[SET_W-1:0] : rob_lookup_laddr[SET_W-1:0];

    assign walk_force = walk_valid && (walk_wait == 2'd3);
    assign walk_take  = walk_valid && (walk_force || (!s1_load && !s1_stall));

    // The address is chosen for both outcomes of stage 1 and the decision
    // picks one at the end. A read that nobody uses is harmless, so the
    // enable covers every cycle in which one may be needed.
    wire             walk_take_free = walk_valid && (walk_force || !s1_incoming);
    wire [SET_W-1:0] raddr_held = walk_force ? walk_set : s1_set;
    wire [SET_W-1:0] raddr_free = walk_take_free ? walk_set : next_set;

    wire             tag_re = s1_valid || s1_incoming || walk_valid;
    wire [SET_W-1:0] tag_raddr = s1_stall ? raddr_held : raddr_free;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            walk_wait  <= 2'd0;
            s1_tags_ok <= 1'b0;
        end else begin
            if (walk_take || !walk_valid) begin
                walk_wait <= 2'd0;
            end else begin
                walk_wait <= walk_wait + 1'b1;
            end
            s1_tags_ok <= !walk_take;
        end
    end

    reg              walk1_valid;
    reg  [SET_W-1:0] walk1_set;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            walk1_valid <= 1'b0;
        end else begin
            walk1_valid <= walk_take;
        end
    end

    always @(posedge clk) begin
        if (walk_take) begin
            walk1_set <= walk_set;
        end
    end

    // Valid bits and LRU order per set

    reg  [CACHE_SETS*CACHE_WAYS-1:0] valid_q;
    reg  [CACHE_SETS*LRU_W-1:0]      lru_q;

    // Install choice

    wire [SET_W-1:0]       inst_set = inst_laddr[SET_W-1:0];
    wire [CACHE_TAG_W-1:0] inst_tag = inst_laddr[LINE_ADDR_W-1:SET_W];
    reg  [CACHE_WAYS-1:0]  inst_valid4;
    reg  [LRU_W-1:0]       inst_lru_q;
    wire [LRU_W-1:0]       inst_lru;
    wire [CACHE_WAYS-1:0]  inst_free = inst_mask & ~inst_valid4;
    wire [CACHE_WAYS-1:0]  inst_free_first = inst_free & (~inst_free + 1'b1);
    wire [CACHE_WAYS-1:0]  inst_old;
    reg  [CACHE_WAYS-1:0]  inst_way_1h;
    reg  [WAY_W-1:0]       inst_way;

    // A hit of the previous cycle reaches the LRU flops only at the end of
    // this one, so the install choice applies it here.
    assign inst_lru = (s2_write && s2_set == inst_set) ? lru_touch(inst_lru_q, s2_way) : inst_lru_q;
    assign inst_old = lru_oldest(inst_lru, inst_mask);

    always @(*) begin
        inst_way_1h = (|inst_free) ? inst_free_first : inst_old;
        inst_way = {inst_way_1h[3] || inst_way_1h[2], inst_way_1h[3] || inst_way_1h[1]};
    end

    // Tag RAMs

    wire [CACHE_TAG_W-1:0] tag_rdata [0:CACHE_WAYS-1];
    wire [CACHE_WAYS-1:0]  inst_we;

    generate
        for (g = 0; g < CACHE_WAYS; g = g + 1) begin : g_tag
            emp_ram_1r1w #(
                .WIDTH (CACHE_TAG_W),
                .DEPTH (CACHE_SETS),
                .ADDR_W(SET_W)
            ) u_tag_ram (
                .clk  (clk),
                .re   (tag_re),
                .raddr(tag_raddr),
                .rdata(tag_rdata[g]),
                .we   (inst_we[g]),
                .waddr(inst_set),
                .wdata(inst_tag)
            );
        end
    endgenerate

    // Install bypass
    // The tag RAM returns the old tag for a set written in the read cycle, so
    // we take the tag of the previous cycle's install in its place.
    reg                    prev_inst;
    reg  [SET_W-1:0]       prev_set;
    reg  [WAY_W-1:0]       prev_way;
    reg  [CACHE_TAG_W-1:0] prev_tag;

    wire [SET_W-1:0]       cmp_set = walk1_valid ? walk1_set : s1_set;
    wire [CACHE_TAG_W-1:0] eff_tag [0:CACHE_WAYS-1];

    generate
        for (g = 0; g < CACHE_WAYS; g = g + 1) begin : g_bypass
            assign eff_tag[g] = (prev_inst && prev_set == cmp_set && prev_way == g[WAY_W-1:0]) ?
                                prev_tag : tag_rdata[g];
        end
    endgenerate

    // Stage 1 decision

    reg  [CACHE_WAYS-1:0] s1_valid4;
    wire [CACHE_WAYS-1:0] hit_1h;

    generate
        for (g = 0; g < CACHE_WAYS; g = g + 1) begin : g_hit
            assign hit_1h[g] = s1_valid4[g] && (eff_tag[g] == s1_tag);
        end
    endgenerate

    wire             s1_hit = |hit_1h;
    wire [WAY_W-1:0] hit_way = {hit_1h[3] || hit_1h[2], hit_1h[3] || hit_1h[1]};

    // Pending bit and way mask
    // Both come late from ports, so the pending bit is picked with a one-hot
    // select from flops, and the mask of every domain is tested before the
    // domain is picked.
    wire [NUM_DOMAINS-1:0] no_ways;

    generate
        for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_no_ways
            assign no_ways[g] = (regs_d_way_mask[g*CACHE_WAYS+:CACHE_WAYS] == {CACHE_WAYS{1'b0}});
        end
    endgenerate

    wire s1_pending = |(inval_now & s1_slot_sel);
    wire s1_no_ways = no_ways[s1_domain_q];

    wire out_hit    = !s1_pending && s1_hit;
    wire out_miss   = !s1_pending && !s1_hit && !s1_no_ways;
    wire out_merge  = out_miss && cam_accept;
    wire out_alloc  = out_miss && !cam_match && free_any;

    wire hit_fire   = s1_fire && out_hit;

    assign alloc_valid = s1_fire && out_alloc;
    assign alloc_id    = free_id;
    assign merge_valid = s1_fire && out_merge;
    assign merge_id    = cam_accept_id;
    assign merge_index = cam_accept_index;
    assign s1_rd_valid = s1_fire && !out_hit && !out_merge;
    assign s1_rd_fill  = out_alloc;
    assign s1_reserve  = hit_fire;

    assign s1_laddr  = s1_laddr_q;
    assign s1_domain = s1_domain_q;
    assign s1_jslot  = s1_jslot_q;
    assign s1_line   = s1_line_q;
    assign s1_row    = s1_row_q;

    // Install commit
    // An install always takes its way's one-port data RAM, and a hit read of
    // that way waits in stage 1 for a cycle. A hit reads its way whether or
    // not stage 1 goes ahead, because the read changes nothing and its enable
    // then waits for the tag compare only.
    assign s1_conflict = inst_req && !s1_pending && hit_1h[inst_way];
    assign inst_done   = inst_req;
    assign inst_we     = inst_done ? inst_way_1h : {CACHE_WAYS{1'b0}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            prev_inst <= 1'b0;
        end else begin
            prev_inst <= inst_done;
        end
    end

    always @(posedge clk) begin
        if (inst_done) begin
            prev_set <= inst_set;
            prev_way <= inst_way;
            prev_tag <= inst_tag;
        end
    end

    // Data RAMs

    wire [LINE_BITS-1:0] data_rdata[0:CACHE_WAYS-1];

    generate
        for (g = 0; g < CACHE_WAYS; g = g + 1) begin : g_data
            wire rd = s1_valid && hit_1h[g];

            emp_ram_1rw #(
                .WIDTH (LINE_BITS),
                .DEPTH (CACHE_SETS),
                .ADDR_W(SET_W)
            ) u_data_ram (
                .clk  (clk),
                .en   (rd || inst_we[g]),
                .we   (inst_we[g]),
                .addr (inst_we[g] ? inst_set : s1_set),
                .wdata(inst_data),
                .rdata(data_rdata[g])
            );
        end
    endgenerate

    // Stage 2, hit data into the output queue

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s2_write <= 1'b0;
        end else begin
            s2_write <= hit_fire;
        end
    end

    // Taken from every valid stage 1 and used only with s2_write
    always @(posedge clk) begin
        if (s1_valid) begin
            s2_domain <= s1_domain_q;
            s2_line   <= s1_line_q;
            s2_row    <= s1_row_q;
            s2_way    <= hit_way;
            s2_set    <= s1_set;
        end
    end

    assign s2_data = data_rdata[s2_way];

    // Invalidation walk compare
    // Line addresses of the four ways, checked against the slot's extent.

    wire [CACHE_WAYS-1:0] walk_clear;

    generate
        for (g = 0; g < CACHE_WAYS; g = g + 1) begin : g_walk
            wire [LINE_ADDR_W-1:0] way_laddr = {eff_tag[g], walk1_set};

            assign walk_clear[g] = walk1_valid && (way_laddr >= walk_lo) &&
                                   ({{(HI_W-LINE_ADDR_W){1'b0}}, way_laddr} < walk_hi);
        end
    endgenerate

    // Valid and LRU updates
    // The new state of the hit set, the install set and the walked set is
    // formed once and written back to the addressed set. Hits update the order
    // from stage 2, installs when they commit. A clear of the walk and an
    // install into the same way leave the install valid.

    wire [LRU_W-1:0]      hit_lru_q = lru_q[s2_set*LRU_W +: LRU_W];
    wire [LRU_W-1:0]      hit_lru_new = lru_touch(hit_lru_q, s2_way);
    wire [LRU_W-1:0]      inst_lru_new = lru_touch(inst_lru, inst_way);

    wire                  inst_walk = walk1_valid && (walk1_set == inst_set);
    wire [CACHE_WAYS-1:0] walk_valid_q = valid_q[walk1_set*CACHE_WAYS +: CACHE_WAYS];
    wire [CACHE_WAYS-1:0] walk_valid_new = walk_valid_q & ~walk_clear;
    wire [CACHE_WAYS-1:0] inst_valid_new = (inst_valid4 & ~(inst_walk ? walk_clear : {CACHE_WAYS{1'b0}})) |
                                           inst_way_1h;

    generate
        for (g = 0; g < CACHE_SETS; g = g + 1) begin : g_set
            wire inst_here = inst_done && (inst_set == g[SET_W-1:0]);
            wire hit_here = s2_write && (s2_set == g[SET_W-1:0]);
            wire walk_here = walk1_valid && (walk1_set == g[SET_W-1:0]);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    valid_q[g*CACHE_WAYS +: CACHE_WAYS] <= {CACHE_WAYS{1'b0}};
                    lru_q[g*LRU_W +: LRU_W]             <= {LRU_W{1'b0}};
                end else begin
                    if (inst_here) begin
                        valid_q[g*CACHE_WAYS+:CACHE_WAYS] <= inst_valid_new;
                    end else if (walk_here) begin
                        valid_q[g*CACHE_WAYS+:CACHE_WAYS] <= walk_valid_new;
                    end
                    if (inst_here) begin
                        lru_q[g*LRU_W+:LRU_W] <= inst_lru_new;
                    end else if (hit_here) begin
                        lru_q[g*LRU_W+:LRU_W] <= hit_lru_new;
                    end
                end
            end
        end
    endgenerate

    // Copies of the stage 1 set and the install set
    // The valid bits of the set in stage 1, and the valid bits and LRU order
    // of the set that the fill engine installs into, have flops of their own.
    // Each copy is formed a cycle ahead, with that cycle's install, walk and
    // hit applied, so neither the hit compare nor the install choice waits
    // for a 256-way select. A copy is used only while its stage holds a
    // lookup or a head.

    wire                  s1_inst = inst_done && (inst_set == s1_set);
    wire                  s1_walk = walk1_valid && (walk1_set == s1_set);
    wire                  next_inst = inst_done && (inst_set == next_set);
    wire                  next_walk = walk1_valid && (walk1_set == next_set);
    wire [CACHE_WAYS-1:0] next_valid_q = valid_q[next_set*CACHE_WAYS +: CACHE_WAYS];

    wire [CACHE_WAYS-1:0] s1_valid4_held = s1_inst ? inst_valid_new :
                                           s1_walk ? s1_valid4 & ~walk_clear : s1_valid4;
    wire [CACHE_WAYS-1:0] s1_valid4_next = next_inst ? inst_valid_new :
                                           next_walk ? next_valid_q & ~walk_clear : next_valid_q;

    always @(posedge clk) begin
        s1_valid4 <= s1_stall ? s1_valid4_held : s1_valid4_next;
    end

    wire                  load_inst = inst_done && (inst_set == inst_load_set);
    wire                  load_walk = walk1_valid && (walk1_set == inst_load_set);
    wire                  load_hit = s2_write && (s2_set == inst_load_set);
    wire [CACHE_WAYS-1:0] load_valid_q = valid_q[inst_load_set*CACHE_WAYS +: CACHE_WAYS];
    wire [LRU_W-1:0]      load_lru_q = lru_q[inst_load_set*LRU_W +: LRU_W];

    always @(posedge clk) begin
        if (inst_load) begin
            inst_valid4 <= load_inst ? inst_valid_new : load_walk ? load_valid_q & ~walk_clear : load_valid_q;
            inst_lru_q  <= load_inst ? inst_lru_new : load_hit ? hit_lru_new : load_lru_q;
        end else begin
            inst_valid4 <= inst_done ? inst_valid_new : inst_walk ? inst_valid4 & ~walk_clear : inst_valid4;
            inst_lru_q  <= inst_done ? inst_lru_new : inst_lru;
        end
    end

endmodule
