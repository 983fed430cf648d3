// Formal properties of emp_cache, bound into the unit.
module emp_cache_fv (
    clk,
    rst_n,
    regs_d_way_mask,
    rob_lookup_valid,
    cache_lookup_ready,
    rob_lookup_domain,
    rob_lookup_jslot,
    rob_lookup_slot,
    rob_lookup_laddr,
    rob_lookup_line,
    rob_lookup_row,
    cache_rd_valid,
    rob_cache_rd_ready,
    cache_rd_domain,
    cache_rd_laddr,
    cache_rd_line,
    cache_rd_row,
    cache_rd_fill,
    cache_rd_mshr,
    rob_fill_valid,
    rob_fill_mshr,
    rob_fill_err,
    cache_wr_valid,
    rob_cache_wr_ready,
    cache_wr_line,
    cache_wr_row,
    cache_wr_err,
    cache_tag_free_valid,
    cache_tag_free_domain,
    alloc_valid,
    alloc_id,
    s1_laddr,
    s1_domain,
    inst_done,
    inst_laddr,
    inst_we,
    inst_mshr,
    free_now,
    free_mshr,
    sweep_state,
    walk_lo,
    walk_hi,
    mshr_busy,
    mshr_count,
    s1_valid,
    hold_valid,
    read_count,
    outq_reserved,
    mshr_filled,
    mshr_failed,
    mshr_marked,
    mshr_laddr,
    mshr_owner,
    e1_valid,
    e1_head,
    e1_last,
    e1_failed,
    e1_laddr,
    e1_mask,
    cur_valid,
    cur_mshr,
    free_any,
    free_id,
    fill_queue_mem,
    fill_queue_rd_ptr,
    fill_queue_used,
    fill_queue_wr_ptr,
    read_queue_wr_ptr,
    read_queue_mem,
    read_queue_rd_ptr,
    lru,
    valid_q,
    s1_valid4,
    inst_valid4,
    inst_lru,
    hold_domain,
    hold_laddr,
    hold_line,
    hold_row,
    s1_line,
    s1_row,
    s2_write,
    s2_domain,
    s2_line,
    s2_row,
    outq_ready,
    outq_rd_ptr,
    outq_wr_ptr,
    outq_meta,
    out_domain,
    waiter_mem,
    waiter_rdata,
    cur_next,
    cur_count,
    mark_step,
    mark_tail,
    mark_check,
    mark_valid,
    mark_id,
    mark_index_q,
    mark_line_q,
    inst_freeze,
    regs_inval_valid,
    cache_inval_ready,
    cache_inval_done
);

`include "emp_defs.vh"

    localparam WCOUNT_W  = WAITER_W + 1;
    localparam ST_IDLE   = 3'd0;
    localparam ST_BOUNDS = 3'd3;
    localparam ST_WALK   = 3'd4;
    localparam ST_DONE   = 3'd5;
    localparam RQ_DEPTH  = 4;
    localparam OQ_META_W = 2 * LINE_ID_W + 1;
    localparam WAITER_REC = DOMAIN_W + JSLOT_W + 2 * LINE_ID_W;
    localparam RQ_W      = DOMAIN_W + LINE_ADDR_W + 2 * LINE_ID_W + 1 + MSHR_W;

    input logic                                clk;
    input logic                                rst_n;
    input logic [NUM_DOMAINS*CACHE_WAYS-1:0]   regs_d_way_mask;
    input logic                                rob_lookup_valid;
    input logic                                cache_lookup_ready;
    input logic [DOMAIN_W-1:0]                 rob_lookup_domain;
    input logic [JSLOT_W-1:0]                  rob_lookup_jslot;
    input logic [SLOT_W-1:0]                   rob_lookup_slot;
    input logic [LINE_ADDR_W-1:0]              rob_lookup_laddr;
    input logic [LINE_ID_W-1:0]                rob_lookup_line;
    input logic [LINE_ID_W-1:0]                rob_lookup_row;
    input logic                                cache_rd_valid;
    input logic                                rob_cache_rd_ready;
    input logic [DOMAIN_W-1:0]                 cache_rd_domain;
    input logic [LINE_ADDR_W-1:0]              cache_rd_laddr;
    input logic [LINE_ID_W-1:0]                cache_rd_line;
    input logic [LINE_ID_W-1:0]                cache_rd_row;
    input logic                                cache_rd_fill;
    input logic [MSHR_W-1:0]                   cache_rd_mshr;
    input logic                                rob_fill_valid;
    input logic [MSHR_W-1:0]                   rob_fill_mshr;
    input logic                                rob_fill_err;
    input logic                                cache_wr_valid;
    input logic                                rob_cache_wr_ready;
    input logic [LINE_ID_W-1:0]                cache_wr_line;
    input logic [LINE_ID_W-1:0]                cache_wr_row;
    input logic                                cache_wr_err;
    input logic                                cache_tag_free_valid;
    input logic [DOMAIN_W-1:0]                 cache_tag_free_domain;
    input logic                                alloc_valid;
    input logic [MSHR_W-1:0]                   alloc_id;
    input logic [LINE_ADDR_W-1:0]              s1_laddr;
    input logic [DOMAIN_W-1:0]                 s1_domain;
    input logic                                inst_done;
    input logic [LINE_ADDR_W-1:0]              inst_laddr;
    input logic [CACHE_WAYS-1:0]               inst_we;
    input logic [MSHR_W-1:0]                   inst_mshr;
    input logic                                free_now;
    input logic [MSHR_W-1:0]                   free_mshr;
    input logic [2:0]                          sweep_state;
    input logic [LINE_ADDR_W-1:0]              walk_lo;
    input logic [ADDR_W-1:0]                   walk_hi;
    input logic [NUM_MSHRS-1:0]                mshr_busy;
    input logic [NUM_MSHRS*WCOUNT_W-1:0]       mshr_count;
    input logic                                s1_valid;
    input logic                                hold_valid;
    input logic [2:0]                          read_count;
    input logic [NUM_DOMAINS*3-1:0]            outq_reserved;
    input logic [NUM_MSHRS-1:0]                mshr_filled;
    input logic [NUM_MSHRS-1:0]                mshr_failed;
    input logic [NUM_MSHRS-1:0]                mshr_marked;
    input logic [NUM_MSHRS*LINE_ADDR_W-1:0]    mshr_laddr;
    input logic [NUM_MSHRS*DOMAIN_W-1:0]       mshr_owner;
    input logic                                e1_valid;
    input logic                                e1_head;
    input logic                                e1_last;
    input logic                                e1_failed;
    input logic [LINE_ADDR_W-1:0]              e1_laddr;
    input logic [CACHE_WAYS-1:0]               e1_mask;
    input logic                                cur_valid;
    input logic [MSHR_W-1:0]                   cur_mshr;
    input logic                                free_any;
    input logic [MSHR_W-1:0]                   free_id;
    input logic [MSHR_W-1:0]                   fill_queue_mem [NUM_MSHRS];
    input logic [MSHR_W-1:0]                   fill_queue_rd_ptr;
    input logic [MSHR_W:0]                     fill_queue_used;
    input logic [MSHR_W-1:0]                   fill_queue_wr_ptr;
    input logic [1:0]                          read_queue_wr_ptr;
    input logic [RQ_W-1:0]                     read_queue_mem [RQ_DEPTH];
    input logic [1:0]                          read_queue_rd_ptr;
    input logic [CACHE_SETS*6-1:0]             lru;
    input logic [CACHE_SETS*CACHE_WAYS-1:0]    valid_q;
    input logic [CACHE_WAYS-1:0]               s1_valid4;
    input logic [CACHE_WAYS-1:0]               inst_valid4;
    input logic [5:0]                          inst_lru;
    input logic [DOMAIN_W-1:0]                 hold_domain;
    input logic [LINE_ADDR_W-1:0]              hold_laddr;
    input logic [LINE_ID_W-1:0]                hold_line;
    input logic [LINE_ID_W-1:0]                hold_row;
    input logic [LINE_ID_W-1:0]                s1_line;
    input logic [LINE_ID_W-1:0]                s1_row;
    input logic                                s2_write;
    input logic [DOMAIN_W-1:0]                 s2_domain;
    input logic [LINE_ID_W-1:0]                s2_line;
    input logic [LINE_ID_W-1:0]                s2_row;
    input logic [NUM_DOMAINS*3-1:0]            outq_ready;
    input logic [NUM_DOMAINS*2-1:0]            outq_rd_ptr;
    input logic [NUM_DOMAINS*2-1:0]            outq_wr_ptr;
    input logic [NUM_DOMAINS*4*OQ_META_W-1:0]  outq_meta;
    input logic [DOMAIN_W-1:0]                 out_domain;
    input logic [WAITER_REC-1:0]               waiter_mem [NUM_MSHRS*MSHR_WAITERS];
    input logic [WAITER_REC-1:0]               waiter_rdata;
    input logic [WCOUNT_W-1:0]                 cur_next;
    input logic [WCOUNT_W-1:0]                 cur_count;
    input logic [MSHR_W:0]                     mark_step;
    input logic [1:0]                          mark_tail;
    input logic                                mark_check;
    input logic                                mark_valid;
    input logic [MSHR_W-1:0]                   mark_id;
    input logic [MSHR_W-1:0]                   mark_index_q;
    input logic [LINE_ADDR_W-1:0]              mark_line_q;
    input logic                                inst_freeze;
    input logic                                regs_inval_valid;
    input logic                                cache_inval_ready;
    input logic                                cache_inval_done;

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    wire lookup_take = rob_lookup_valid && cache_lookup_ready;
    wire rd_take     = cache_rd_valid && rob_cache_rd_ready;
    wire wr_take     = cache_wr_valid && rob_cache_wr_ready;

    // Lookups of emp_rob hold until taken, and a reorder line has one lookup
    // open at a time
    logic                 lookup_wait;
    logic [DOMAIN_W+JSLOT_W+SLOT_W+LINE_ADDR_W+2*LINE_ID_W-1:0] lookup_last;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lookup_wait <= 1'b0;
        end else begin
            lookup_wait <= rob_lookup_valid && !cache_lookup_ready;
        end
    end

    always_ff @(posedge clk) begin
        lookup_last <= {rob_lookup_domain, rob_lookup_jslot, rob_lookup_slot, rob_lookup_laddr,
                        rob_lookup_line, rob_lookup_row};
    end

    logic [ROB_LINES-1:0]   open;
    logic [DOMAIN_W-1:0]    line_domain [ROB_LINES];
    logic [LINE_ADDR_W-1:0] line_laddr  [ROB_LINES];
    logic [LINE_ID_W-1:0]   line_row    [ROB_LINES];

    always_comb begin
        if (lookup_wait) begin
            assume (rob_lookup_valid);
            assume ({rob_lookup_domain, rob_lookup_jslot, rob_lookup_slot, rob_lookup_laddr,
                     rob_lookup_line, rob_lookup_row} == lookup_last);
        end
        if (rob_lookup_valid) begin
            assume (!open[rob_lookup_line]);
        end
    end

    // Way masks stay fixed, because WAY_MASK is refused while the domain is active
    a_masks_static: assume property (@(posedge clk) init || regs_d_way_mask == $past(regs_d_way_mask));

    // A fill beat comes once for each fill read that emp_rob took, one cycle
    // or more after it, with any response
    logic [NUM_MSHRS-1:0] fill_wait;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            fill_wait <= '0;
        end else begin
            if (rob_fill_valid) begin
                fill_wait[rob_fill_mshr] <= 1'b0;
            end
            if (rd_take && cache_rd_fill) begin
                fill_wait[cache_rd_mshr] <= 1'b1;
            end
        end
    end

    always_comb begin
        if (rob_fill_valid) begin
            assume (fill_wait[rob_fill_mshr]);
        end
    end

    // Open lookups and their answers
    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            open <= '0;
        end else begin
            if (rd_take) begin
                open[cache_rd_line] <= 1'b0;
            end
            if (wr_take) begin
                open[cache_wr_line] <= 1'b0;
            end
            if (lookup_take) begin
                open[rob_lookup_line] <= 1'b1;
            end
        end
    end

    always_ff @(posedge clk) begin
        if (lookup_take) begin
            line_domain[rob_lookup_line] <= rob_lookup_domain;
            line_laddr[rob_lookup_line]  <= rob_lookup_laddr;
            line_row[rob_lookup_line]    <= rob_lookup_row;
        end
    end

    wire [DOMAIN_W-1:0]    rd_domain = line_domain[cache_rd_line];
    wire [LINE_ADDR_W-1:0] rd_laddr  = line_laddr[cache_rd_line];
    wire [LINE_ID_W-1:0]   rd_row    = line_row[cache_rd_line];
    wire [DOMAIN_W-1:0]    wr_domain = line_domain[cache_wr_line];
    wire [LINE_ID_W-1:0]   wr_row    = line_row[cache_wr_line];

    // Each lookup taken gets one read (its own fill, uncached or re-issued)
    // or one write (hit, replay or error), with its own line, row and domain
    a_rd_answer: assert property (@(posedge clk) disable iff (!rst_n)
        !rd_take || (open[cache_rd_line] && cache_rd_domain == rd_domain &&
                     cache_rd_laddr == rd_laddr && cache_rd_row == rd_row));
    a_wr_answer: assert property (@(posedge clk) disable iff (!rst_n)
        !wr_take || (open[cache_wr_line] && cache_wr_row == wr_row));
    a_one_answer: assert property (@(posedge clk) disable iff (!rst_n)
        !(rd_take && wr_take && cache_rd_line == cache_wr_line));
    // Once the cache holds no lookup (none in stage 1 or its buffer, no read
    // queued, no write reserved or offered, no MSHR busy), none is open
    wire holds_none = !s1_valid && !hold_valid && read_count == '0 && outq_reserved == '0 &&
                      !cache_wr_valid && mshr_busy == '0;

    a_none_left: assert property (@(posedge clk) disable iff (!rst_n)
        !holds_none || open == '0);
    a_fill_read_once: assert property (@(posedge clk) disable iff (!rst_n)
        !(rd_take && cache_rd_fill) || !fill_wait[cache_rd_mshr]);

    // One tag per write taken, in the next cycle and for the write's domain
    logic                wr_taken;
    logic [DOMAIN_W-1:0] wr_taken_domain;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_taken <= 1'b0;
        end else begin
            wr_taken <= wr_take;
        end
    end

    always_ff @(posedge clk) begin
        wr_taken_domain <= wr_domain;
    end

    a_tag_free: assert property (@(posedge clk) disable iff (!rst_n)
        cache_tag_free_valid == wr_taken);
    a_tag_owner: assert property (@(posedge clk) disable iff (!rst_n)
        !cache_tag_free_valid || cache_tag_free_domain == wr_taken_domain);

    // MSHRs as stage 1 allocates them and the engine frees them. An MSHR that
    // holds a line of the extent when a walk begins is swept. The walk begins
    // in the cycle after the sweep's bounds state, with its extent loaded.
    logic walk_begin;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            walk_begin <= 1'b0;
        end else begin
            walk_begin <= sweep_state == ST_BOUNDS;
        end
    end

    logic [NUM_MSHRS-1:0]   held;
    logic [NUM_MSHRS-1:0]   filled;
    logic [NUM_MSHRS-1:0]   failed;
    logic [NUM_MSHRS-1:0]   swept;
    logic [LINE_ADDR_W-1:0] held_laddr [NUM_MSHRS];
    logic [DOMAIN_W-1:0]    held_owner [NUM_MSHRS];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            held   <= '0;
            filled <= '0;
            failed <= '0;
            swept  <= '0;
        end else begin
            for (int m = 0; m < NUM_MSHRS; m++) begin
                if (walk_begin && held[m] && held_laddr[m] >= walk_lo &&
                    {{(ADDR_W-LINE_ADDR_W){1'b0}}, held_laddr[m]} < walk_hi) begin
                    swept[m] <= 1'b1;
                end
            end
            if (rob_fill_valid) begin
                filled[rob_fill_mshr] <= 1'b1;
                failed[rob_fill_mshr] <= rob_fill_err;
            end
            if (free_now) begin
                held[free_mshr] <= 1'b0;
            end
            if (alloc_valid) begin
                held[alloc_id]   <= 1'b1;
                filled[alloc_id] <= 1'b0;
                failed[alloc_id] <= 1'b0;
                swept[alloc_id]  <= 1'b0;
            end
        end
    end

    always_ff @(posedge clk) begin
        if (alloc_valid) begin
            held_laddr[alloc_id] <= s1_laddr;
            held_owner[alloc_id] <= s1_domain;
        end
    end

    wire [LINE_ADDR_W-1:0] inst_held_laddr = held_laddr[inst_mshr];
    wire [DOMAIN_W-1:0]    inst_owner      = held_owner[inst_mshr];
    wire [CACHE_WAYS-1:0]  inst_allowed    = regs_d_way_mask[inst_owner*CACHE_WAYS +: CACHE_WAYS];

    // An install is the fill of a held MSHR of its line, without an error and
    // not swept, into one way that the allocating domain's mask allows
    a_alloc_unheld: assert property (@(posedge clk) disable iff (!rst_n)
        !alloc_valid || !held[alloc_id]);
    a_install_fill: assert property (@(posedge clk) disable iff (!rst_n)
        !inst_done || (held[inst_mshr] && filled[inst_mshr] && inst_held_laddr == inst_laddr));
    a_install_ok: assert property (@(posedge clk) disable iff (!rst_n)
        !inst_done || !failed[inst_mshr]);
    a_install_swept: assert property (@(posedge clk) disable iff (!rst_n)
        !inst_done || !swept[inst_mshr]);
    a_install_way: assert property (@(posedge clk) disable iff (!rst_n)
        !inst_done || (inst_we != '0 && (inst_we & (inst_we - 1'b1)) == '0 && (inst_we & ~inst_allowed) == '0));
    a_free_held: assert property (@(posedge clk) disable iff (!rst_n)
        !free_now || (held[free_mshr] && filled[free_mshr]));

    // A full waiter list served by one fill, and the same after an error
    wire [WCOUNT_W-1:0] free_count = mshr_count[free_mshr*WCOUNT_W +: WCOUNT_W];

    c_full_list: cover property (@(posedge clk) disable iff (!rst_n)
        free_now && free_count == MSHR_WAITERS && !failed[free_mshr]);
    c_full_list_error: cover property (@(posedge clk) disable iff (!rst_n)
        free_now && free_count == MSHR_WAITERS && failed[free_mshr]);
    c_swept_fill: cover property (@(posedge clk) disable iff (!rst_n)
        free_now && swept[free_mshr] && !failed[free_mshr]);

    // Invalidation offers. The sweep takes an offer only while idle and
    // answers each with one done pulse, so emp_regs sees one sweep at a time.
    logic inval_sweeping;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            inval_sweeping <= 1'b0;
        end else if (regs_inval_valid && cache_inval_ready) begin
            inval_sweeping <= 1'b1;
        end else if (cache_inval_done) begin
            inval_sweeping <= 1'b0;
        end
    end

    a_inval_state: assert property (@(posedge clk) disable iff (!rst_n)
        inval_sweeping == (sweep_state != ST_IDLE));
    l_sweep_state: assert property (@(posedge clk) disable iff (!rst_n)
        sweep_state == ST_IDLE || sweep_state == ST_BOUNDS || sweep_state == ST_WALK || sweep_state == ST_DONE);
    a_inval_busy: assert property (@(posedge clk) disable iff (!rst_n)
        !inval_sweeping || !cache_inval_ready);
    a_inval_done: assert property (@(posedge clk) disable iff (!rst_n)
        !cache_inval_done || inval_sweeping);
    c_inval_done: cover property (@(posedge clk) disable iff (!rst_n) cache_inval_done);

    // Invariants of the induction, MSHRs. Each MSHR of the RTL matches its
    // shadow, and a held MSHR sits in exactly one place on its way from
    // allocation to free: its fill read in the read queue, the read taken and
    // the beat awaited, the fill queue, or the engine. A swept MSHR that is
    // not yet marked has its mark still coming from the walk, which holds
    // installs until every mark is seen.
    logic [NUM_MSHRS-1:0] queued;
    logic [NUM_MSHRS-1:0] queued_twice;
    logic [NUM_MSHRS-1:0] read_out;
    logic [NUM_MSHRS-1:0] read_twice;
    logic [NUM_MSHRS-1:0] entry_ok;
    logic [NUM_MSHRS-1:0] place_ok;
    logic [NUM_MSHRS-1:0] mark_ok;
    logic [MSHR_W-1:0]    fill_slot;
    logic [1:0]           read_slot;
    logic [RQ_W-1:0]      read_entry;
    logic [NUM_MSHRS-1:0] in_engine;

    always_comb begin
        queued       = '0;
        queued_twice = '0;
        read_out     = '0;
        read_twice   = '0;
        for (int k = 0; k < NUM_MSHRS; k++) begin
            fill_slot = fill_queue_rd_ptr + k[MSHR_W-1:0];
            if (k < fill_queue_used) begin
                if (queued[fill_queue_mem[fill_slot]]) queued_twice[fill_queue_mem[fill_slot]] = 1'b1;
                queued[fill_queue_mem[fill_slot]] = 1'b1;
            end
        end
        for (int k = 0; k < RQ_DEPTH; k++) begin
            read_slot  = read_queue_rd_ptr + k[1:0];
            read_entry = read_queue_mem[read_slot];
            if (k < read_count && read_entry[MSHR_W]) begin
                if (read_out[read_entry[MSHR_W-1:0]]) read_twice[read_entry[MSHR_W-1:0]] = 1'b1;
                read_out[read_entry[MSHR_W-1:0]] = 1'b1;
            end
        end
        for (int m = 0; m < NUM_MSHRS; m++) begin
            in_engine[m] = e1_valid && inst_mshr == m;
            entry_ok[m]  = !held[m] ||
                           (held_laddr[m] == mshr_laddr[m*LINE_ADDR_W +: LINE_ADDR_W] &&
                            held_owner[m] == mshr_owner[m*DOMAIN_W +: DOMAIN_W]);
            place_ok[m]  = !queued_twice[m] && !read_twice[m] &&
                           (held[m] && filled[m] ? queued[m] != in_engine[m] && !read_out[m] && !fill_wait[m] :
                            held[m]              ? !queued[m] && !in_engine[m] && read_out[m] != fill_wait[m] :
                                                   !queued[m] && !in_engine[m] && !read_out[m] && !fill_wait[m]);
            mark_ok[m]   = !(held[m] && swept[m] && !mshr_marked[m]) ||
                           (sweep_state == ST_WALK && held_laddr[m] >= walk_lo &&
                            {{(ADDR_W-LINE_ADDR_W){1'b0}}, held_laddr[m]} < walk_hi &&
                            ((!mark_step[MSHR_W] && mark_step[MSHR_W-1:0] <= m) ||
                             (mark_check && mark_index_q == m && mark_line_q == held_laddr[m]) ||
                             (mark_valid && mark_id == m)));
        end
    end

    l_queues: assert property (@(posedge clk) disable iff (!rst_n)
        fill_queue_used <= NUM_MSHRS && fill_queue_wr_ptr == fill_queue_rd_ptr + fill_queue_used[MSHR_W-1:0] &&
        read_count <= RQ_DEPTH && read_queue_wr_ptr == read_queue_rd_ptr + read_count[1:0]);
    l_busy: assert property (@(posedge clk) disable iff (!rst_n) held == mshr_busy);
    l_filled: assert property (@(posedge clk) disable iff (!rst_n) filled == mshr_filled && failed == mshr_failed);
    l_entry: assert property (@(posedge clk) disable iff (!rst_n) &entry_ok);
    l_place: assert property (@(posedge clk) disable iff (!rst_n) &place_ok);
    l_free_pick: assert property (@(posedge clk) disable iff (!rst_n) !free_any || !held[free_id]);
    l_engine: assert property (@(posedge clk) disable iff (!rst_n)
        e1_valid ? held[inst_mshr] && filled[inst_mshr] && cur_valid == !e1_last && (!cur_valid || cur_mshr == inst_mshr) :
                   !cur_valid);
    l_head: assert property (@(posedge clk) disable iff (!rst_n)
        !e1_valid || (e1_failed == failed[inst_mshr] && e1_laddr == inst_held_laddr && e1_mask == inst_allowed));
    l_mark: assert property (@(posedge clk) disable iff (!rst_n) &mark_ok);
    l_mark_tail: assert property (@(posedge clk) disable iff (!rst_n)
        sweep_state != ST_WALK ? !mark_check && !mark_valid :
        !mark_step[MSHR_W]     ? mark_tail == 2'd3 :
        mark_step == NUM_MSHRS && (!mark_check || mark_tail == 2'd3) && (!mark_valid || mark_tail >= 2'd2));
    l_walk_begin: assert property (@(posedge clk) disable iff (!rst_n)
        !walk_begin || (sweep_state == ST_WALK && mark_step == '0));

    // Each set's LRU bits order its four ways. The bits stand for the pairs
    // 0-1, 0-2, 0-3, 1-2, 1-3 and 2-3 and are set when the higher way is the
    // older, and no three ways may form a cycle.
    function automatic int pair(int a, int b);
        return (a == 0) ? b - 1 : (a == 1) ? b + 1 : 5;
    endfunction

    logic [CACHE_SETS-1:0] lru_ok;

    always_comb begin
        for (int t = 0; t < CACHE_SETS; t++) begin
            lru_ok[t] = 1'b1;
            for (int a = 0; a < 2; a++) begin
                for (int b = a + 1; b < 3; b++) begin
                    for (int c = b + 1; c < 4; c++) begin
                        if (lru[t*6+pair(a, b)] == lru[t*6+pair(b, c)] && lru[t*6+pair(a, c)] != lru[t*6+pair(a, b)]) begin
                            lru_ok[t] = 1'b0;
                        end
                    end
                end
            end
        end
    end

    l_lru: assert property (@(posedge clk) disable iff (!rst_n) &lru_ok);

    // The lookup pipeline's flop copies of the stage 1 set and the install set
    wire [SET_W-1:0] s1_set   = s1_laddr[SET_W-1:0];
    wire [SET_W-1:0] inst_set = inst_laddr[SET_W-1:0];

    l_s1_valid4: assert property (@(posedge clk) disable iff (!rst_n)
        !s1_valid || s1_valid4 == valid_q[s1_set*CACHE_WAYS +: CACHE_WAYS]);
    l_inst_state: assert property (@(posedge clk) disable iff (!rst_n)
        !(e1_valid && e1_head) ||
        (inst_valid4 == valid_q[inst_set*CACHE_WAYS +: CACHE_WAYS] && inst_lru == lru[inst_set*6 +: 6]));

    // Invariants of the induction, lookups. Every open lookup sits in exactly
    // one place with its own fields: the hold buffer, stage 1, stage 2, an
    // output queue entry or register, the read queue, a waiter list not yet
    // walked, or the engine. The output queues count their reservations.
    logic [3:0]             line_count [ROB_LINES];
    logic [ROB_LINES-1:0]   count_ok;
    logic                   fields_ok;
    logic [NUM_DOMAINS-1:0] outq_ok;
    logic [NUM_MSHRS-1:0]   list_ok;
    logic [2:0]             oq_slot;
    logic [OQ_META_W-1:0]   oq_entry;
    logic [RQ_W-1:0]        rq_entry;
    logic [WAITER_REC-1:0]  waiter;
    logic [LINE_ID_W-1:0]   entry_line;
    logic [WCOUNT_W-1:0]    first_open;
    logic [WCOUNT_W-1:0]    list_count;

    always_comb begin
        for (int l = 0; l < ROB_LINES; l++) line_count[l] = '0;
        fields_ok = 1'b1;

        if (hold_valid) begin
            line_count[hold_line] = line_count[hold_line] + 1'b1;
            if (hold_domain != line_domain[hold_line] || hold_laddr != line_laddr[hold_line] ||
                hold_row != line_row[hold_line]) fields_ok = 1'b0;
        end
        if (s1_valid) begin
            line_count[s1_line] = line_count[s1_line] + 1'b1;
            if (s1_domain != line_domain[s1_line] || s1_laddr != line_laddr[s1_line] ||
                s1_row != line_row[s1_line]) fields_ok = 1'b0;
        end
        if (s2_write) begin
            line_count[s2_line] = line_count[s2_line] + 1'b1;
            if (s2_domain != line_domain[s2_line] || s2_row != line_row[s2_line]) fields_ok = 1'b0;
        end

        for (int d = 0; d < NUM_DOMAINS; d++) begin
            for (int k = 0; k < 4; k++) begin
                oq_slot  = {d[DOMAIN_W-1:0], outq_rd_ptr[d*2 +: 2] + k[1:0]};
                oq_entry = outq_meta[oq_slot*OQ_META_W +: OQ_META_W];
                entry_line = oq_entry[OQ_META_W-1 -: LINE_ID_W];
                if (k < outq_ready[d*3 +: 3]) begin
                    line_count[entry_line] = line_count[entry_line] + 1'b1;
                    if (d != line_domain[entry_line] || oq_entry[LINE_ID_W:1] != line_row[entry_line]) fields_ok = 1'b0;
                end
            end
        end
        if (cache_wr_valid) begin
            line_count[cache_wr_line] = line_count[cache_wr_line] + 1'b1;
            if (out_domain != line_domain[cache_wr_line] || cache_wr_row != line_row[cache_wr_line]) fields_ok = 1'b0;
        end

        for (int k = 0; k < RQ_DEPTH; k++) begin
            rq_entry   = read_queue_mem[read_queue_rd_ptr + k[1:0]];
            entry_line = rq_entry[MSHR_W+1+LINE_ID_W +: LINE_ID_W];
            if (k < read_count) begin
                line_count[entry_line] = line_count[entry_line] + 1'b1;
                if (rq_entry[RQ_W-1 -: DOMAIN_W] != line_domain[entry_line] ||
                    rq_entry[MSHR_W+1+2*LINE_ID_W +: LINE_ADDR_W] != line_laddr[entry_line] ||
                    rq_entry[MSHR_W+1 +: LINE_ID_W] != line_row[entry_line]) fields_ok = 1'b0;
            end
        end

        for (int m = 0; m < NUM_MSHRS; m++) begin
            list_count = mshr_count[m*WCOUNT_W +: WCOUNT_W];
            first_open = (cur_valid && cur_mshr == m) ? cur_next :
                         (e1_valid && inst_mshr == m) ? list_count : 1;
            for (int j = 1; j < MSHR_WAITERS; j++) begin
                waiter     = waiter_mem[m*MSHR_WAITERS + j];
                entry_line = waiter[LINE_ID_W +: LINE_ID_W];
                if (held[m] && j < list_count && j >= first_open) begin
                    line_count[entry_line] = line_count[entry_line] + 1'b1;
                    if (waiter[WAITER_REC-1 -: DOMAIN_W] != line_domain[entry_line] ||
                        waiter[LINE_ID_W-1:0] != line_row[entry_line] ||
                        held_laddr[m] != line_laddr[entry_line]) fields_ok = 1'b0;
                end
            end
            list_ok[m] = !held[m] || (list_count >= 1 && list_count <= MSHR_WAITERS);
        end
        entry_line = waiter_rdata[LINE_ID_W +: LINE_ID_W];
        if (e1_valid && !e1_head) begin
            line_count[entry_line] = line_count[entry_line] + 1'b1;
            if (waiter_rdata[WAITER_REC-1 -: DOMAIN_W] != line_domain[entry_line] ||
                waiter_rdata[LINE_ID_W-1:0] != line_row[entry_line] ||
                inst_held_laddr != line_laddr[entry_line]) fields_ok = 1'b0;
        end

        for (int l = 0; l < ROB_LINES; l++) count_ok[l] = line_count[l] == {3'b000, open[l]};
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            outq_ok[d] = outq_reserved[d*3 +: 3] <= 4 && outq_ready[d*3 +: 3] <= 4 &&
                         outq_wr_ptr[d*2 +: 2] == outq_rd_ptr[d*2 +: 2] + outq_ready[d*3 +: 2] &&
                         outq_reserved[d*3 +: 3] == outq_ready[d*3 +: 3] + (s2_write && s2_domain == d);
        end
    end

    l_open: assert property (@(posedge clk) disable iff (!rst_n) &count_ok);
    l_fields: assert property (@(posedge clk) disable iff (!rst_n) fields_ok);
    l_outq: assert property (@(posedge clk) disable iff (!rst_n) &outq_ok);
    l_lists: assert property (@(posedge clk) disable iff (!rst_n) &list_ok);
    l_cursor: assert property (@(posedge clk) disable iff (!rst_n)
        !cur_valid || (cur_count == mshr_count[cur_mshr*WCOUNT_W +: WCOUNT_W] && cur_next >= 1 && cur_next < cur_count));

endmodule

bind emp_cache emp_cache_fv u_cache_fv (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_d_way_mask      (regs_d_way_mask),
    .rob_lookup_valid     (rob_lookup_valid),
    .cache_lookup_ready   (cache_lookup_ready),
    .rob_lookup_domain    (rob_lookup_domain),
    .rob_lookup_jslot     (rob_lookup_jslot),
    .rob_lookup_slot      (rob_lookup_slot),
    .rob_lookup_laddr     (rob_lookup_laddr),
    .rob_lookup_line      (rob_lookup_line),
    .rob_lookup_row       (rob_lookup_row),
    .cache_rd_valid       (cache_rd_valid),
    .rob_cache_rd_ready   (rob_cache_rd_ready),
    .cache_rd_domain      (cache_rd_domain),
    .cache_rd_laddr       (cache_rd_laddr),
    .cache_rd_line        (cache_rd_line),
    .cache_rd_row         (cache_rd_row),
    .cache_rd_fill        (cache_rd_fill),
    .cache_rd_mshr        (cache_rd_mshr),
    .rob_fill_valid       (rob_fill_valid),
    .rob_fill_mshr        (rob_fill_mshr),
    .rob_fill_err         (rob_fill_err),
    .cache_wr_valid       (cache_wr_valid),
    .rob_cache_wr_ready   (rob_cache_wr_ready),
    .cache_wr_line        (cache_wr_line),
    .cache_wr_row         (cache_wr_row),
    .cache_wr_err         (cache_wr_err),
    .cache_tag_free_valid (cache_tag_free_valid),
    .cache_tag_free_domain(cache_tag_free_domain),
    .alloc_valid          (alloc_valid),
    .alloc_id             (alloc_id),
    .s1_laddr             (s1_laddr),
    .s1_domain            (s1_domain),
    .inst_done            (inst_done),
    .inst_laddr           (inst_laddr),
    .inst_we              (u_lookup.inst_we),
    .inst_mshr            (u_mshr.e1_mshr),
    .free_now             (u_mshr.free_now),
    .free_mshr            (u_mshr.e1_mshr),
    .sweep_state          (u_sweep.state),
    .walk_lo              (walk_lo),
    .walk_hi              (walk_hi),
    .mshr_busy            (u_mshr.busy),
    .mshr_count           (u_mshr.count),
    .s1_valid             (u_lookup.s1_valid),
    .hold_valid           (u_lookup.hold_valid),
    .read_count           (rdq_count),
    .outq_reserved        (u_outq.reserved),
    .mshr_filled          (u_mshr.filled),
    .mshr_failed          (u_mshr.failed),
    .mshr_marked          (u_mshr.marked),
    .mshr_laddr           (u_mshr.laddr),
    .mshr_owner           (u_mshr.owner_domain),
    .e1_valid             (u_mshr.e1_valid),
    .e1_head              (u_mshr.e1_head),
    .e1_last              (u_mshr.e1_last),
    .e1_failed            (u_mshr.e1_failed),
    .e1_laddr             (u_mshr.e1_laddr),
    .e1_mask              (u_mshr.e1_mask),
    .cur_valid            (u_mshr.cur_valid),
    .cur_mshr             (u_mshr.cur_mshr),
    .free_any             (u_mshr.free_any),
    .free_id              (u_mshr.free_id),
    .fill_queue_mem       (u_mshr.u_fill_queue.mem),
    .fill_queue_rd_ptr    (u_mshr.u_fill_queue.rd_ptr),
    .fill_queue_used      (u_mshr.u_fill_queue.used),
    .fill_queue_wr_ptr    (u_mshr.u_fill_queue.wr_ptr),
    .read_queue_wr_ptr    (u_read_queue.wr_ptr),
    .read_queue_mem       (u_read_queue.mem),
    .read_queue_rd_ptr    (u_read_queue.rd_ptr),
    .lru                  (u_lookup.lru_q),
    .valid_q              (u_lookup.valid_q),
    .s1_valid4            (u_lookup.s1_valid4),
    .inst_valid4          (u_lookup.inst_valid4),
    .inst_lru             (u_lookup.inst_lru_q),
    .hold_domain          (u_lookup.hold_domain),
    .hold_laddr           (u_lookup.hold_laddr),
    .hold_line            (u_lookup.hold_line),
    .hold_row             (u_lookup.hold_row),
    .s1_line              (s1_line),
    .s1_row               (s1_row),
    .s2_write             (s2_write),
    .s2_domain            (s2_domain),
    .s2_line              (s2_line),
    .s2_row               (s2_row),
    .outq_ready           (u_outq.ready_cnt),
    .outq_rd_ptr          (u_outq.rd_ptr),
    .outq_wr_ptr          (u_outq.wr_ptr),
    .outq_meta            (u_outq.meta),
    .out_domain           (u_outq.out_domain),
    .waiter_mem           (u_mshr.u_waiter_ram.g_flop.mem),
    .waiter_rdata         (u_mshr.waiter_rdata),
    .cur_next             (u_mshr.cur_next),
    .cur_count            (u_mshr.cur_count),
    .mark_step            (u_sweep.mark_step),
    .mark_tail            (u_sweep.mark_tail),
    .mark_check           (u_sweep.mark_check),
    .mark_valid           (mark_valid),
    .mark_id              (mark_id),
    .mark_index_q         (u_sweep.mark_index_q),
    .mark_line_q          (u_sweep.mark_line_q),
    .inst_freeze          (inst_freeze),
    .regs_inval_valid     (regs_inval_valid),
    .cache_inval_ready    (cache_inval_ready),
    .cache_inval_done     (cache_inval_done)
);
