// Formal properties of emp_rob, bound into the unit.
module emp_rob_fv (
    clk,
    rst_n,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_split,
    rob_burst_valid,
    rob_burst_beats,
    rdq_burst_ready,
    rdq_burst_tag,
    rdq_rob_valid,
    rdq_rob_tag,
    rdq_rob_last,
    rob_lookup_valid,
    cache_lookup_ready,
    cache_rd_valid,
    rob_cache_rd_ready,
    cache_rd_domain,
    cache_rd_laddr,
    cache_rd_line,
    cache_rd_row,
    cache_rd_fill,
    cache_rd_mshr,
    cache_wr_valid,
    rob_cache_wr_ready,
    cache_wr_line,
    cache_wr_row,
    cache_wr_err,
    free_count,
    alloc_step,
    alloc_line,
    alloc_at_first,
    free_push,
    free_push_line,
    sel_fire,
    sel_domain,
    sel_line,
    pick_valid,
    pick_meta,
    wr_q_uroom,
    rob_urow_valid,
    rob_urow_jslot,
    rob_ent_free_valid,
    rob_ent_free_idx
);

`include "emp_defs.vh"

    localparam SEQ_W      = LINE_ID_W + 1;
    localparam BURST_CAP  = 4;
    localparam BURST_CW   = 3;

    input logic                     clk;
    input logic                     rst_n;
    input logic                     sched_row_valid;
    input logic                     rob_row_ready;
    input logic [RM_W-1:0]          sched_row_meta;
    input logic [ROW_LINES_W-1:0]   sched_row_split;
    input logic                     rob_burst_valid;
    input logic [BURST_BEATS_W-1:0] rob_burst_beats;
    input logic                     rdq_burst_ready;
    input logic [TAG_W-1:0]         rdq_burst_tag;
    input logic                     rdq_rob_valid;
    input logic [TAG_W-1:0]         rdq_rob_tag;
    input logic                     rdq_rob_last;
    input logic                     rob_lookup_valid;
    input logic                     cache_lookup_ready;
    input logic                     cache_rd_valid;
    input logic                     rob_cache_rd_ready;
    input logic [DOMAIN_W-1:0]      cache_rd_domain;
    input logic [LINE_ADDR_W-1:0]   cache_rd_laddr;
    input logic [LINE_ID_W-1:0]     cache_rd_line;
    input logic [LINE_ID_W-1:0]     cache_rd_row;
    input logic                     cache_rd_fill;
    input logic [MSHR_W-1:0]        cache_rd_mshr;
    input logic                     cache_wr_valid;
    input logic                     rob_cache_wr_ready;
    input logic [LINE_ID_W-1:0]     cache_wr_line;
    input logic [LINE_ID_W-1:0]     cache_wr_row;
    input logic                     cache_wr_err;
    input logic [LINE_CNT_W-1:0]    free_count;
    input logic                     alloc_step;
    input logic [LINE_ID_W-1:0]     alloc_line;
    input logic                     alloc_at_first;
    input logic                     free_push;
    input logic [LINE_ID_W-1:0]     free_push_line;
    input logic                     sel_fire;
    input logic [DOMAIN_W-1:0]      sel_domain;
    input logic [LINE_ID_W-1:0]     sel_line;
    input logic                     pick_valid;
    input logic [RM_W-1:0]          pick_meta;
    input logic [NUM_QUEUES-1:0]    wr_q_uroom;
    input logic                     rob_urow_valid;
    input logic [JSLOT_W-1:0]       rob_urow_jslot;
    input logic                     rob_ent_free_valid;
    input logic [ENT_W-1:0]         rob_ent_free_idx;

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    // Items from emp_sched are well formed
    wire [KIND_W-1:0]      in_kind = sched_row_meta[RM_KIND_LSB +: KIND_W];
    wire [ROW_LINES_W-1:0] in_nlines = sched_row_meta[RM_NLINES_LSB +: ROW_LINES_W];
    wire [DOMAIN_W-1:0]    in_domain = sched_row_meta[RM_DOMAIN_LSB +: DOMAIN_W];
    wire                   accept = sched_row_valid && rob_row_ready;

    wire in_reads = in_kind == KIND_ROW || in_kind == KIND_GRAD || in_kind == KIND_UPD;

    always_comb begin
        if (sched_row_valid) begin
            assume (in_kind <= KIND_UPD);
            if (in_kind == KIND_GRAD || in_kind == KIND_UPD) begin
                assume (sched_row_meta[RM_UPD_BIT] && !sched_row_meta[RM_CACHE_BIT]);
            end
            if (in_reads) begin
                assume (in_nlines >= 1 && in_nlines <= MAX_ROW_LINES);
                assume (sched_row_split >= 1 && sched_row_split <= in_nlines);
            end
        end
    end

    // The cache side is free apart from holding a request until it is taken.
    // Ownership and order must not depend on what the cache answers.
    logic                   rd_wait;
    logic                   wr_wait;
    logic [2*LINE_ID_W+DOMAIN_W+LINE_ADDR_W+MSHR_W:0] rd_last;
    logic [2*LINE_ID_W:0]   wr_last;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rd_wait <= 1'b0;
            wr_wait <= 1'b0;
        end else begin
            rd_wait <= cache_rd_valid && !rob_cache_rd_ready;
            wr_wait <= cache_wr_valid && !rob_cache_wr_ready;
        end
    end

    always_ff @(posedge clk) begin
        rd_last <= {cache_rd_domain, cache_rd_laddr, cache_rd_line, cache_rd_row, cache_rd_fill, cache_rd_mshr};
        wr_last <= {cache_wr_line, cache_wr_row, cache_wr_err};
    end

    always_comb begin
        if (rd_wait) begin
            assume (cache_rd_valid);
            assume ({cache_rd_domain, cache_rd_laddr, cache_rd_line, cache_rd_row, cache_rd_fill,
                     cache_rd_mshr} == rd_last);
        end
        if (wr_wait) begin
            assume (cache_wr_valid);
            assume ({cache_wr_line, cache_wr_row, cache_wr_err} == wr_last);
        end
    end

    // emp_rdq: a fresh tag per burst, beats only for bursts in flight, RLAST
    // on the last beat. At most BURST_CAP bursts are in flight.
    logic [BURST_CAP-1:0]     burst_valid;
    logic [TAG_W-1:0]         burst_tag   [BURST_CAP];
    logic [BURST_BEATS_W-1:0] burst_left  [BURST_CAP];
    logic [BURST_CW-1:0]      burst_count;
    logic                     beat_found;
    logic [BURST_CW-1:0]      beat_sel;
    logic                     tag_busy;
    logic                     push_found;
    logic [BURST_CW-1:0]      push_sel;

    wire burst_issue = rob_burst_valid && rdq_burst_ready;

    always_comb begin
        beat_found = 1'b0;
        beat_sel   = '0;
        tag_busy   = 1'b0;
        push_found = 1'b0;
        push_sel   = '0;
        for (int i = BURST_CAP - 1; i >= 0; i--) begin
            if (burst_valid[i] && burst_tag[i] == rdq_rob_tag) begin
                beat_found = 1'b1;
                beat_sel   = i[BURST_CW-1:0];
            end
            if (burst_valid[i] && burst_tag[i] == rdq_burst_tag) begin
                tag_busy = 1'b1;
            end
            if (!burst_valid[i]) begin
                push_found = 1'b1;
                push_sel   = i[BURST_CW-1:0];
            end
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            burst_valid <= '0;
        end else begin
            if (rdq_rob_valid) begin
                burst_left[beat_sel] <= burst_left[beat_sel] - 1'b1;
                if (rdq_rob_last) begin
                    burst_valid[beat_sel] <= 1'b0;
                end
            end
            if (burst_issue) begin
                burst_valid[push_sel] <= 1'b1;
                burst_tag[push_sel]   <= rdq_burst_tag;
                burst_left[push_sel]  <= rob_burst_beats;
            end
        end
    end

    always_comb begin
        if (rdq_burst_ready) begin
            assume (push_found && !tag_busy);
        end
        if (rdq_rob_valid) begin
            assume (beat_found);
            assume (rdq_rob_last == (burst_left[beat_sel] == 1));
        end
    end

    // Lines held by items, and the grant order per domain
    logic [ROB_LINES-1:0]  held;
    logic [LINE_CNT_W:0]   held_count;
    logic [NUM_DOMAINS-1:0][SEQ_W-1:0] grant_seq;
    logic [NUM_DOMAINS-1:0][SEQ_W-1:0] leave_seq;
    logic [SEQ_W-1:0]      alloc_seq;
    logic [SEQ_W-1:0]      line_seq  [ROB_LINES];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            held       <= '0;
            held_count <= '0;
            grant_seq  <= '0;
            leave_seq  <= '0;
        end else begin
            if (free_push) begin
                held[free_push_line] <= 1'b0;
            end
            if (alloc_step) begin
                held[alloc_line] <= 1'b1;
            end
            held_count <= held_count + alloc_step - free_push;
            if (accept) begin
                grant_seq[in_domain] <= grant_seq[in_domain] + 1'b1;
            end
            if (sel_fire) begin
                leave_seq[sel_domain] <= leave_seq[sel_domain] + 1'b1;
            end
        end
    end

    always_ff @(posedge clk) begin
        if (accept) begin
            alloc_seq <= grant_seq[in_domain];
        end
        if (alloc_step && alloc_at_first) begin
            line_seq[alloc_line] <= alloc_seq;
        end
    end

    wire [SEQ_W-1:0] sel_seq = line_seq[sel_line];
    wire [SEQ_W-1:0] sel_expect = leave_seq[sel_domain];

    // Ownership and count
    a_lines_kept: assert property (@(posedge clk) disable iff (!rst_n)
        held_count + free_count == ROB_LINES);
    a_alloc_free_line: assert property (@(posedge clk) disable iff (!rst_n)
        !alloc_step || !held[alloc_line]);
    a_free_held_line: assert property (@(posedge clk) disable iff (!rst_n)
        !free_push || held[free_push_line]);

    // Release order
    a_release_order: assert property (@(posedge clk) disable iff (!rst_n)
        !sel_fire || sel_seq == sel_expect);

    // A line taken again after it was freed, and the third item of a
    // domain released
    logic [ROB_LINES-1:0] freed_once;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            freed_once <= '0;
        end else if (free_push) begin
            freed_once[free_push_line] <= 1'b1;
        end
    end

    // Update table entries. emp_sched grants an entry only while it is free,
    // and here an entry is live from the grant of its UPD until the row is
    // announced on rob_urow or the entry is freed, so neither happens twice
    // and a row announced never frees its entry.
    wire [ENT_W-1:0]  in_ent = sched_row_meta[RM_ENT_LSB +: ENT_W];
    wire              pick_urow = pick_valid && pick_meta[RM_KIND_LSB +: KIND_W] == KIND_UPD;
    wire [ENT_W-1:0]  pick_ent = pick_meta[RM_ENT_LSB +: ENT_W];
    wire [QUEUE_W-1:0] urow_queue = rob_urow_jslot[JSEQ_W +: QUEUE_W];

    logic [NUM_ENTS-1:0]   ent_live;
    logic                  pick_fired;
    logic [NUM_QUEUES-1:0] pick_uroom;

    always_comb begin
        if (accept && in_kind == KIND_UPD) begin
            assume (!ent_live[in_ent]);
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            ent_live   <= '0;
            pick_fired <= 1'b0;
            pick_uroom <= '0;
        end else begin
            if (rob_urow_valid) begin
                ent_live[pick_ent] <= 1'b0;
            end
            if (rob_ent_free_valid) begin
                ent_live[rob_ent_free_idx] <= 1'b0;
            end
            if (accept && in_kind == KIND_UPD) begin
                ent_live[in_ent] <= 1'b1;
            end
            pick_fired <= sel_fire;
            pick_uroom <= wr_q_uroom;
        end
    end

    a_ent_free_once: assert property (@(posedge clk) disable iff (!rst_n)
        !rob_ent_free_valid || ent_live[rob_ent_free_idx]);
    a_urow_once: assert property (@(posedge clk) disable iff (!rst_n)
        !rob_urow_valid || (pick_urow && ent_live[pick_ent]));

    // A row is announced only after a pick made while its queue had room
    a_urow_room: assert property (@(posedge clk) disable iff (!rst_n)
        !rob_urow_valid || (pick_fired && pick_uroom[urow_queue]));

    c_ent_freed: cover property (@(posedge clk) disable iff (!rst_n) rob_ent_free_valid);
    c_urow: cover property (@(posedge clk) disable iff (!rst_n) rob_urow_valid);

    c_line_reused: cover property (@(posedge clk) disable iff (!rst_n)
        alloc_step && freed_once[alloc_line]);
    c_third_release: cover property (@(posedge clk) disable iff (!rst_n)
        sel_fire && sel_expect == 2);

endmodule

bind emp_rob emp_rob_fv u_rob_fv (
    .clk            (clk),
    .rst_n          (rst_n),
    .sched_row_valid(sched_row_valid),
    .rob_row_ready  (rob_row_ready),
    .sched_row_meta (sched_row_meta),
    .sched_row_split(sched_row_split),
    .rob_burst_valid(rob_burst_valid),
    .rob_burst_beats(rob_burst_beats),
    .rdq_burst_ready(rdq_burst_ready),
    .rdq_burst_tag  (rdq_burst_tag),
    .rdq_rob_valid  (rdq_rob_valid),
    .rdq_rob_tag    (rdq_rob_tag),
    .rdq_rob_last   (rdq_rob_last),
    .rob_lookup_valid   (rob_lookup_valid),
    .cache_lookup_ready (cache_lookup_ready),
    .cache_rd_valid     (cache_rd_valid),
    .rob_cache_rd_ready (rob_cache_rd_ready),
    .cache_rd_domain    (cache_rd_domain),
    .cache_rd_laddr     (cache_rd_laddr),
    .cache_rd_line      (cache_rd_line),
    .cache_rd_row       (cache_rd_row),
    .cache_rd_fill      (cache_rd_fill),
    .cache_rd_mshr      (cache_rd_mshr),
    .cache_wr_valid     (cache_wr_valid),
    .rob_cache_wr_ready (rob_cache_wr_ready),
    .cache_wr_line      (cache_wr_line),
    .cache_wr_row       (cache_wr_row),
    .cache_wr_err       (cache_wr_err),
    .free_count     (ROB_LINES[LINE_CNT_W-1:0] - init_line + free_ram_count + LINE_CNT_W'(free_head_valid)),
    .alloc_step     (alloc_step),
    .alloc_line     (alloc_line),
    .alloc_at_first (alloc_at_first),
    .free_push      (free_push),
    .free_push_line (free_push_line),
    .sel_fire       (sel_fire),
    .sel_domain     (sel_domain),
    .sel_line       (sel_line),
    .pick_valid     (u_release.pick_valid_s1),
    .pick_meta      (u_release.pick_meta),
    .wr_q_uroom     (wr_q_uroom),
    .rob_urow_valid (rob_urow_valid),
    .rob_urow_jslot (rob_urow_jslot),
    .rob_ent_free_valid (rob_ent_free_valid),
    .rob_ent_free_idx   (rob_ent_free_idx)
);
