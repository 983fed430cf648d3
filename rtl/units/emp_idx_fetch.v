// Array read issue. Every queue has three streams (offsets, indices, weights),
// each a ring of staging lines inside the queue's 16. A stream reads its
// current segment (one job's part of the array) ahead in line-aligned pieces
// of up to four lines and at most half the ring, inside one 256-byte block and
// inside the ring, and only once the whole piece has free lines. The next
// job's segment starts where the last one ended in the ring, so a queue keeps
// reading across job boundaries. One read is offered at a time, round robin
// between queues whose domain has room in the scheduler.
module emp_idx_fetch (
    clk,
    rst_n,
    setup_valid,
    setup_queue,
    setup_stream,
    setup_seq,
    setup_line,
    setup_lines,
    setup_first,
    setup_last,
    setup_wide,
    setup_wsum,
    drain,
    walk_seq,
    abort,
    queue_domain,
    sched_idx_room,
    free_valid,
    free_queue,
    free_stream,
    land_valid,
    land_queue,
    idx_rd_valid,
    sched_idx_rd_ready,
    idx_rd_queue,
    idx_rd_domain,
    idx_rd_addr,
    idx_rd_beats,
    idx_rd_sline,
    alloc_valid,
    alloc_queue,
    alloc_pos,
    alloc_count,
    alloc_seq,
    alloc_head,
    alloc_first,
    alloc_tail,
    alloc_last,
    alloc_wide,
    alloc_line,
    in_use_all,
    layout_wsum,
    ring_reset,
    off_free,
    idx_free,
    wgt_free,
    rings_idle,
    clear
);

    `include "emp_defs.vh"
    `include "emp_idx_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire setup_valid;
    input wire [QUEUE_W-1:0] setup_queue;
    input wire [STREAM_W-1:0] setup_stream;
    input wire [JSEQ_W-1:0] setup_seq;
    input wire [LADDR_W-1:0] setup_line;
    input wire [LINES_W-1:0] setup_lines;
    input wire [ENTRY_W-1:0] setup_first;
    input wire [ENTRY_W-1:0] setup_last;
    input wire setup_wide;
    input wire setup_wsum;
    input wire [NUM_QUEUES-1:0] drain;
    input wire [NUM_QUEUES*JSEQ_W-1:0] walk_seq;
    input wire [NUM_QUEUES-1:0] abort;
    input wire [NUM_QUEUES*DOMAIN_W-1:0] queue_domain;
    input wire [NUM_DOMAINS-1:0] sched_idx_room;
    input wire free_valid;
    input wire [QUEUE_W-1:0] free_queue;
    input wire [STREAM_W-1:0] free_stream;
    input wire land_valid;
    input wire [QUEUE_W-1:0] land_queue;
    output reg idx_rd_valid;
    input wire sched_idx_rd_ready;
    output reg [QUEUE_W-1:0] idx_rd_queue;
    output reg [DOMAIN_W-1:0] idx_rd_domain;
    output reg [ADDR_W-1:0] idx_rd_addr;
    output reg [CTL_BEATS_W-1:0] idx_rd_beats;
    output reg [STAGE_ID_W-1:0] idx_rd_sline;
    output wire alloc_valid;
    output reg [QUEUE_W-1:0] alloc_queue;
    output reg [RING_W-1:0] alloc_pos;
    output reg [CTL_BEATS_W-1:0] alloc_count;
    output reg [JSEQ_W-1:0] alloc_seq;
    output reg alloc_head;
    output reg [ENTRY_W-1:0] alloc_first;
    output reg alloc_tail;
    output reg [ENTRY_W-1:0] alloc_last;
    output reg alloc_wide;
    output reg [LADDR_W-1:0] alloc_line;
    output wire [NUM_STREAMS*USE_W-1:0] in_use_all;
    output reg [NUM_QUEUES-1:0] layout_wsum;
    output wire ring_reset;
    output wire [NUM_QUEUES-1:0] off_free;
    output wire [NUM_QUEUES-1:0] idx_free;
    output wire [NUM_QUEUES-1:0] wgt_free;
    output wire [NUM_QUEUES-1:0] rings_idle;
    output wire [NUM_QUEUES-1:0] clear;

    localparam [CTL_BEATS_W-1:0] GROUP_BEATS = 3'd4;

    // Stream state
    reg  [NUM_STREAMS*LINES_W-1:0] lines_left;
    reg  [NUM_STREAMS*LADDR_W-1:0] next_line;
    reg  [NUM_STREAMS*JSEQ_W-1:0] seg_seq;
    reg  [NUM_STREAMS-1:0] seg_head;
    reg  [NUM_STREAMS*ENTRY_W-1:0] seg_first;
    reg  [NUM_STREAMS*ENTRY_W-1:0] seg_last;
    reg  [NUM_STREAMS-1:0] seg_wide;
    reg  [NUM_STREAMS*RING_W-1:0] wr_ptr;
    reg  [NUM_STREAMS*USE_W-1:0] in_use;
    reg  [NUM_QUEUES*USE_W-1:0] pending;

    wire [NUM_STREAMS-1:0]             want_req;
    wire [NUM_STREAMS*CTL_BEATS_W-1:0] want_all;
    wire [NUM_STREAMS*RING_W-1:0]      pos_all;
    wire [NUM_STREAMS-1:0]             take;
    wire [NUM_STREAMS*RING_W-1:0]      wr_after_all;
    wire [NUM_STREAMS-1:0]             freed_all;
    wire [NUM_STREAMS-1:0]             setup_all;
    wire [NUM_STREAMS-1:0]             cut_all;
    wire [NUM_STREAMS-1:0]             busy_all;
    wire [NUM_STREAMS-1:0]             reset_all;

    wire [NUM_QUEUES-1:0]        landed;
    wire [NUM_QUEUES*USE_W-1:0]  issued;
    wire [NUM_QUEUES-1:0]        queue_req;
    wire [NUM_QUEUES-1:0]        queue_grant;
    wire                         queue_any;
    wire                         load = queue_any && (!idx_rd_valid || sched_idx_rd_ready);

    // The ring of the weights is reset together with the index ring
    wire reset_hit = setup_valid && (setup_stream == S_IDX) && rings_idle[setup_queue];
    assign ring_reset = reset_hit;

    genvar g;
    generate
        for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_stream
            localparam [31:0] GQ = g / STREAMS;
            localparam [31:0] GS = g % STREAMS;

            wire [USE_W-1:0] size = (GS == 0) ? OFF_LINES :
                                    (GS == 1) ? (layout_wsum[GQ] ? IDX_LINES_WSUM : IDX_LINES) : WGT_LINES;
            wire [RING_W-1:0] base = (GS == 0) ? OFF_BASE : (GS == 1) ? IDX_BASE : WGT_BASE;
            wire [USE_W-1:0] room = size - {1'b0, wr_ptr[g*RING_W+:RING_W]};
            wire [CTL_BEATS_W-1:0] to_block = GROUP_BEATS - {1'b0, next_line[g*LADDR_W+:2]};
            wire [CTL_BEATS_W-1:0] to_end = (lines_left[g*LINES_W+:LINES_W] < {{(LINES_W - 3) {1'b0}}, GROUP_BEATS}) ?
                                            lines_left[g*LINES_W+:CTL_BEATS_W] : GROUP_BEATS;
            wire [CTL_BEATS_W-1:0] want_a = (to_end < to_block) ? to_end : to_block;

            // A piece takes at most half the ring, so that the next piece is
            // read while the last one is still consumed. A four-line ring read
            // in one four-line piece would wait empty for every read.
            wire [USE_W-1:0] half = {1'b0, size[USE_W-1:1]};
            wire [CTL_BEATS_W-1:0] want_h = ({2'b00, want_a} > half) ? half[CTL_BEATS_W-1:0] : want_a;
            wire [CTL_BEATS_W-1:0] want = ({2'b00, want_h} < room) ? want_h : room[CTL_BEATS_W-1:0];
            wire [USE_W-1:0] free_lines = size - in_use[g*USE_W+:USE_W];

            wire [CTL_BEATS_W-1:0] step = (load && take[g]) ? want : {CTL_BEATS_W{1'b0}};
            wire [USE_W-1:0] wr_sum = {1'b0, wr_ptr[g*RING_W+:RING_W]} + {2'b00, step};

            assign wr_after_all[g*RING_W+:RING_W] = (wr_sum == size) ? {RING_W{1'b0}} : wr_sum[RING_W-1:0];
            assign freed_all[g] = free_valid && (free_queue == GQ[QUEUE_W-1:0]) &&
                                  (free_stream == GS[STREAM_W-1:0]);
            assign setup_all[g] = setup_valid && (setup_queue == GQ[QUEUE_W-1:0]) &&
                                  (setup_stream == GS[STREAM_W-1:0]);
            assign reset_all[g] = reset_hit && (setup_queue == GQ[QUEUE_W-1:0]) && (GS != 0);
            assign busy_all[g] = (lines_left[g*LINES_W+:LINES_W] != {LINES_W{1'b0}});
            assign cut_all[g] = drain[GQ] && (seg_seq[g*JSEQ_W+:JSEQ_W] == walk_seq[GQ*JSEQ_W+:JSEQ_W]);
            assign want_req[g] = busy_all[g] && !cut_all[g] && (free_lines >= {2'b00, want});
            assign want_all[g*CTL_BEATS_W+:CTL_BEATS_W] = want;
            assign pos_all[g*RING_W+:RING_W] = base + wr_ptr[g*RING_W+:RING_W];
            assign in_use_all[g*USE_W+:USE_W] = in_use[g*USE_W+:USE_W];

            // Segment, ring pointer and line count
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    seg_head[g] <= 1'b0;
                    seg_wide[g] <= 1'b0;
                    lines_left[g*LINES_W+:LINES_W] <= {LINES_W{1'b0}};
                    next_line[g*LADDR_W+:LADDR_W] <= {LADDR_W{1'b0}};
                    seg_seq[g*JSEQ_W+:JSEQ_W] <= {JSEQ_W{1'b0}};
                    seg_first[g*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
                    seg_last[g*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
                    wr_ptr[g*RING_W+:RING_W] <= {RING_W{1'b0}};
                    in_use[g*USE_W+:USE_W] <= {USE_W{1'b0}};
                end else begin
                    in_use[g*USE_W+:USE_W] <= in_use[g*USE_W+:USE_W] + {2'b00, step} -
                                              {{(USE_W - 1) {1'b0}}, freed_all[g]};

                    if (setup_all[g]) begin
                        lines_left[g*LINES_W+:LINES_W] <= setup_lines;
                        next_line[g*LADDR_W+:LADDR_W] <= setup_line;
                        seg_seq[g*JSEQ_W+:JSEQ_W] <= setup_seq;
                        seg_head[g] <= 1'b1;
                        seg_first[g*ENTRY_W+:ENTRY_W] <= setup_first;
                        seg_last[g*ENTRY_W+:ENTRY_W] <= setup_last;
                        seg_wide[g] <= setup_wide;
                    end else if (cut_all[g]) begin
                        lines_left[g*LINES_W+:LINES_W] <= {LINES_W{1'b0}};
                    end else if (step != {CTL_BEATS_W{1'b0}}) begin
                        lines_left[g*LINES_W+:LINES_W] <= lines_left[g*LINES_W+:LINES_W] -
                                                          {{(LINES_W - CTL_BEATS_W) {1'b0}}, step};
                        next_line[g*LADDR_W+:LADDR_W] <= next_line[g*LADDR_W+:LADDR_W] +
                                                         {{(LADDR_W - CTL_BEATS_W) {1'b0}}, step};
                        seg_head[g] <= 1'b0;
                    end

                    if (reset_all[g]) begin
                        wr_ptr[g*RING_W+:RING_W] <= {RING_W{1'b0}};
                    end else begin
                        wr_ptr[g*RING_W+:RING_W] <= wr_after_all[g*RING_W+:RING_W];
                    end
                end
            end
        end

        // Offsets first, then indices, then weights
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_queue
            wire [DOMAIN_W-1:0] domain = queue_domain[g*DOMAIN_W+:DOMAIN_W];

            // The offer in flight may take the domain's last free entry
            wire room = sched_idx_room[domain] && !(idx_rd_valid && (idx_rd_domain == domain));

            assign queue_req[g] = (|want_req[g*STREAMS+:STREAMS]) && room && !abort[g];
            assign take[g*STREAMS] = queue_grant[g] && want_req[g*STREAMS];
            assign take[g*STREAMS+1] = queue_grant[g] && !want_req[g*STREAMS] && want_req[g*STREAMS+1];
            assign take[g*STREAMS+2] = queue_grant[g] && !want_req[g*STREAMS] &&
                                       !want_req[g*STREAMS+1] && want_req[g*STREAMS+2];
            assign landed[g] = land_valid && (land_queue == g);
            assign issued[g*USE_W+:USE_W] = (load && queue_grant[g]) ? {2'b00, alloc_count} : {USE_W{1'b0}};
            assign off_free[g] = !busy_all[g*STREAMS];
            assign idx_free[g] = !busy_all[g*STREAMS+1];
            assign wgt_free[g] = !busy_all[g*STREAMS+2];
            assign rings_idle[g] = !busy_all[g*STREAMS+1] && !busy_all[g*STREAMS+2] &&
                                   (in_use[(g*STREAMS+1)*USE_W+:USE_W] == {USE_W{1'b0}}) &&
                                   (in_use[(g*STREAMS+2)*USE_W+:USE_W] == {USE_W{1'b0}});
            assign clear[g] = !(busy_all[g*STREAMS] && cut_all[g*STREAMS]) &&
                              !(busy_all[g*STREAMS+1] && cut_all[g*STREAMS+1]) &&
                              !(busy_all[g*STREAMS+2] && cut_all[g*STREAMS+2]);

            // Ring layout, and lines in flight from offer to landing
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    layout_wsum[g] <= 1'b0;
                    pending[g*USE_W+:USE_W] <= {USE_W{1'b0}};
                end else begin
                    if (reset_hit && (setup_queue == g)) begin
                        layout_wsum[g] <= setup_wsum;
                    end
                    pending[g*USE_W+:USE_W] <= pending[g*USE_W+:USE_W] + issued[g*USE_W+:USE_W] -
                                               {{(USE_W - 1) {1'b0}}, landed[g]};
                end
            end
        end
    endgenerate

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (queue_req),
        .advance(load),
        .grant  (queue_grant),
        .any    (queue_any)
    );

    integer i;
    integer q;
    integer s;

    // Granted piece, also written into the staging line records
    reg [DOMAIN_W-1:0] pick_domain;
    always @(*) begin
        alloc_queue = {QUEUE_W{1'b0}};
        alloc_pos = {RING_W{1'b0}};
        alloc_count = {CTL_BEATS_W{1'b0}};
        alloc_seq = {JSEQ_W{1'b0}};
        alloc_head = 1'b0;
        alloc_first = {ENTRY_W{1'b0}};
        alloc_tail = 1'b0;
        alloc_last = {ENTRY_W{1'b0}};
        alloc_wide = 1'b0;
        alloc_line = {LADDR_W{1'b0}};
        pick_domain = {DOMAIN_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            for (s = 0; s < STREAMS; s = s + 1) begin
                i = q * STREAMS + s;
                alloc_queue = alloc_queue | ({QUEUE_W{take[i]}} & q[QUEUE_W-1:0]);
                alloc_pos = alloc_pos | ({RING_W{take[i]}} & pos_all[i*RING_W+:RING_W]);
                alloc_count = alloc_count | ({CTL_BEATS_W{take[i]}} & want_all[i*CTL_BEATS_W+:CTL_BEATS_W]);
                alloc_seq = alloc_seq | ({JSEQ_W{take[i]}} & seg_seq[i*JSEQ_W+:JSEQ_W]);
                alloc_head = alloc_head | (take[i] & seg_head[i]);
                alloc_first = alloc_first | ({ENTRY_W{take[i]}} & seg_first[i*ENTRY_W+:ENTRY_W]);
                alloc_tail = alloc_tail | (take[i] & (lines_left[i*LINES_W+:LINES_W] ==
                                                      {{(LINES_W - CTL_BEATS_W) {1'b0}},
                                                       want_all[i*CTL_BEATS_W+:CTL_BEATS_W]}));
                alloc_last = alloc_last | ({ENTRY_W{take[i]}} & seg_last[i*ENTRY_W+:ENTRY_W]);
                alloc_wide = alloc_wide | (take[i] & seg_wide[i]);
                alloc_line = alloc_line | ({LADDR_W{take[i]}} & next_line[i*LADDR_W+:LADDR_W]);
                pick_domain = pick_domain | ({DOMAIN_W{take[i]}} & queue_domain[q*DOMAIN_W+:DOMAIN_W]);
            end
        end
    end

    assign alloc_valid = load;

    // Read offer, held until taken
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            idx_rd_valid <= 1'b0;
        end else if (load) begin
            idx_rd_valid <= 1'b1;
        end else if (sched_idx_rd_ready) begin
            idx_rd_valid <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (load) begin
            idx_rd_queue <= alloc_queue;
            idx_rd_domain <= pick_domain;
            idx_rd_addr <= {alloc_line, {LINE_OFS_W{1'b0}}};
            idx_rd_beats <= alloc_count;
            idx_rd_sline <= {alloc_queue, alloc_pos};
        end
    end

endmodule
