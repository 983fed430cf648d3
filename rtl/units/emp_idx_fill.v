// Staging lines and entry buffers. Array beats land in the staging RAM and
// mark their line arrived. Each line carries the job slot sequence of its
// segment and its first and last entry. A shared pipeline reads up to two
// entries per cycle out of an arrived line (round robin between queues,
// offsets first), checks them and pushes them into the stream's entry buffer.
// A line goes back to its ring after its last entry, and lines of a job that
// the walker drains are dropped without a read.
module emp_idx_fill (
    clk,
    rst_n,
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
    ring_reset,
    ring_reset_queue,
    layout_wsum,
    in_use_all,
    rows_all,
    drain,
    walk_seq,
    rdq_stage_valid,
    rdq_stage_line,
    rdq_r_data,
    rdq_r_err,
    free_valid,
    free_queue,
    free_stream,
    off_pop,
    ix_pop,
    wt_pop,
    off_valid,
    off_head,
    ix_valid,
    ix_head,
    wt_valid,
    wt_head,
    clear
);

    `include "emp_defs.vh"
    `include "emp_idx_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire alloc_valid;
    input wire [QUEUE_W-1:0] alloc_queue;
    input wire [RING_W-1:0] alloc_pos;
    input wire [CTL_BEATS_W-1:0] alloc_count;
    input wire [JSEQ_W-1:0] alloc_seq;
    input wire alloc_head;
    input wire [ENTRY_W-1:0] alloc_first;
    input wire alloc_tail;
    input wire [ENTRY_W-1:0] alloc_last;
    input wire alloc_wide;
    input wire [LADDR_W-1:0] alloc_line;
    input wire ring_reset;
    input wire [QUEUE_W-1:0] ring_reset_queue;
    input wire [NUM_QUEUES-1:0] layout_wsum;
    input wire [NUM_STREAMS*USE_W-1:0] in_use_all;
    input wire [NUM_JSLOTS*ROWS_W-1:0] rows_all;
    input wire [NUM_QUEUES-1:0] drain;
    input wire [NUM_QUEUES*JSEQ_W-1:0] walk_seq;
    input wire rdq_stage_valid;
    input wire [STAGE_ID_W-1:0] rdq_stage_line;
    input wire [LINE_BITS-1:0] rdq_r_data;
    input wire rdq_r_err;
    output wire free_valid;
    output reg [QUEUE_W-1:0] free_queue;
    output reg [STREAM_W-1:0] free_stream;
    input wire [NUM_QUEUES-1:0] off_pop;
    input wire [NUM_QUEUES-1:0] ix_pop;
    input wire [NUM_QUEUES-1:0] wt_pop;
    output wire [NUM_QUEUES-1:0] off_valid;
    output wire [NUM_QUEUES*OFF_ENTRY_W-1:0] off_head;
    output wire [NUM_QUEUES-1:0] ix_valid;
    output wire [NUM_QUEUES*IX_ENTRY_W-1:0] ix_head;
    output wire [NUM_QUEUES-1:0] wt_valid;
    output wire [NUM_QUEUES*WT_ENTRY_W-1:0] wt_head;
    output wire [NUM_QUEUES-1:0] clear;

    localparam TAIL_W = 2;
    localparam [ENTRY_W-1:0] LAST_NARROW = 4'd15;
    localparam [ENTRY_W-1:0] LAST_WIDE = 4'd7;
    localparam [ENTRY_CNT_W+1:0] HELD_MAX = ENTRY_DEPTH - GROUP;

    // Staging line records
    reg  [STAGE_LINES-1:0]        arrived;
    reg  [STAGE_LINES-1:0]        line_err;
    reg  [STAGE_LINES*JSEQ_W-1:0] line_seq;
    reg  [STAGE_LINES*ENTRY_W-1:0] line_first;
    reg  [STAGE_LINES*ENTRY_W-1:0] line_last;
    reg  [STAGE_LINES-1:0]        line_wide;
    reg  [STAGE_LINES*TAIL_W-1:0] line_tail;

    // Read side of each stream
    reg  [NUM_STREAMS*RING_W-1:0]  rd_ptr;
    reg  [NUM_STREAMS*ENTRY_W-1:0] entry_ptr;
    reg  [NUM_STREAMS-1:0]         started;

    // Pipeline stages
    reg                    s1_valid;
    reg  [QUEUE_W-1:0]     s1_queue;
    reg  [STREAM_W-1:0]    s1_stream;
    reg  [JSEQ_W-1:0]      s1_seq;
    reg  [ENTRY_W-1:0]     s1_entry;
    reg  [GROUP_W-1:0]     s1_count;
    reg                    s1_wide;
    reg                    s1_sign;
    reg                    s1_err;
    reg  [TAIL_W-1:0]      s1_tail;
    reg  [ROWS_W-1:0]      s1_rows;
    reg                    s2_valid;
    reg  [QUEUE_W-1:0]     s2_queue;
    reg  [STREAM_W-1:0]    s2_stream;
    reg  [JSEQ_W-1:0]      s2_seq;
    reg  [GROUP_W-1:0]     s2_count;
    reg  [VALUE_W-1:0]     s2_value0;
    reg  [VALUE_W-1:0]     s2_value1;
    reg                    s2_err;
    reg  [LADDR_W-1:0]     s2_line_addr;
    reg  [ROWS_W-1:0]      s2_rows;

    wire [LINE_BITS-1:0]   ram_rdata;
    wire [LADDR_W-1:0]     addr_rdata;

    wire [NUM_STREAMS-1:0]             want;
    wire [NUM_STREAMS-1:0]             take;
    wire [NUM_STREAMS-1:0]             discard_all;
    wire [NUM_STREAMS-1:0]             done_all;
    wire [NUM_STREAMS*RING_W-1:0]      pos_all;
    wire [NUM_STREAMS*RING_W-1:0]      tail_pos_all;
    wire [NUM_STREAMS*TAIL_W-1:0]      tail_all;
    wire [NUM_STREAMS*ENTRY_W-1:0]     entry_all;
    wire [NUM_STREAMS*JSEQ_W-1:0]      seq_all;
    wire [NUM_STREAMS-1:0]             wide_all;
    wire [NUM_STREAMS-1:0]             err_all;
    wire [NUM_QUEUES*ROWS_W-1:0]       queue_rows;
    wire [NUM_STREAMS*GROUP_W-1:0]     count_all;
    wire [NUM_STREAMS*RING_W-1:0]      rd_after_all;
    wire [NUM_STREAMS-1:0]             reset_all;
    wire [NUM_STREAMS-1:0]             stale_all;
    wire [NUM_STREAMS*ENTRY_CNT_W-1:0] used_all;
    wire [NUM_QUEUES-1:0]              queue_req;
    wire [NUM_QUEUES-1:0]              queue_grant;
    wire                               queue_any;

    genvar g;
    generate
        for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_stream
            localparam [31:0] GQ = g / STREAMS;
            localparam [31:0] GS = g % STREAMS;

            wire [USE_W-1:0] size = (GS == 0) ? OFF_LINES :
                                    (GS == 1) ? (layout_wsum[GQ] ? IDX_LINES_WSUM : IDX_LINES) : WGT_LINES;
            wire [RING_W-1:0] base = (GS == 0) ? OFF_BASE : (GS == 1) ? IDX_BASE : WGT_BASE;
            wire [RING_W-1:0] pos = base + rd_ptr[g*RING_W+:RING_W];
            // Line records of this queue
            wire [STAGE_LINES_PER_QUEUE*ENTRY_W-1:0] queue_first =
                line_first[GQ*STAGE_LINES_PER_QUEUE*ENTRY_W+:STAGE_LINES_PER_QUEUE*ENTRY_W];
            wire [STAGE_LINES_PER_QUEUE*ENTRY_W-1:0] queue_last =
                line_last[GQ*STAGE_LINES_PER_QUEUE*ENTRY_W+:STAGE_LINES_PER_QUEUE*ENTRY_W];
            wire [STAGE_LINES_PER_QUEUE*JSEQ_W-1:0] queue_seq =
                line_seq[GQ*STAGE_LINES_PER_QUEUE*JSEQ_W+:STAGE_LINES_PER_QUEUE*JSEQ_W];
            wire [STAGE_LINES_PER_QUEUE-1:0] queue_arrived = arrived[GQ*STAGE_LINES_PER_QUEUE+:STAGE_LINES_PER_QUEUE];
            wire [STAGE_LINES_PER_QUEUE-1:0] queue_wide = line_wide[GQ*STAGE_LINES_PER_QUEUE+:STAGE_LINES_PER_QUEUE];
            wire [STAGE_LINES_PER_QUEUE-1:0] queue_err = line_err[GQ*STAGE_LINES_PER_QUEUE+:STAGE_LINES_PER_QUEUE];
            wire [STAGE_LINES_PER_QUEUE*TAIL_W-1:0] queue_tail =
                line_tail[GQ*STAGE_LINES_PER_QUEUE*TAIL_W+:STAGE_LINES_PER_QUEUE*TAIL_W];
            wire [TAIL_W-1:0] tail = queue_tail[pos*TAIL_W+:TAIL_W];

            wire [ENTRY_W-1:0] entry = started[g] ? entry_ptr[g*ENTRY_W+:ENTRY_W] : queue_first[pos*ENTRY_W+:ENTRY_W];
            wire [ENTRY_W-1:0] last = queue_last[pos*ENTRY_W+:ENTRY_W];
            wire two = (last > entry);
            wire [ENTRY_W-1:0] entry_next = entry + 1'b1;
            wire [JSEQ_W-1:0] seq = queue_seq[pos*JSEQ_W+:JSEQ_W];
            wire ours = (seq == walk_seq[GQ*JSEQ_W+:JSEQ_W]);
            wire [ENTRY_CNT_W+1:0] held = {2'b00, used_all[g*ENTRY_CNT_W+:ENTRY_CNT_W]} +
                                          ((s1_valid && (s1_queue == GQ[QUEUE_W-1:0]) &&
                                            (s1_stream == GS[STREAM_W-1:0])) ?
                                           {{ENTRY_CNT_W{1'b0}}, s1_count} : {(ENTRY_CNT_W + 2) {1'b0}}) +
                                          ((s2_valid && (s2_queue == GQ[QUEUE_W-1:0]) &&
                                            (s2_stream == GS[STREAM_W-1:0])) ?
                                           {{ENTRY_CNT_W{1'b0}}, s2_count} : {(ENTRY_CNT_W + 2) {1'b0}});
            wire [USE_W-1:0] rd_sum = {1'b0, rd_ptr[g*RING_W+:RING_W]} + 1'b1;

            assign discard_all[g] = drain[GQ] && ours;
            // The weight ring's lines belong to the index ring outside weighted sum
            wire active = (GS != 2) || layout_wsum[GQ];

            assign want[g] = active && queue_arrived[pos] && (discard_all[g] || (held <= HELD_MAX));
            assign pos_all[g*RING_W+:RING_W] = pos;
            assign tail_pos_all[g*RING_W+:RING_W] = pos + {{(RING_W - TAIL_W) {1'b0}}, tail};
            assign tail_all[g*TAIL_W+:TAIL_W] = tail;
            assign entry_all[g*ENTRY_W+:ENTRY_W] = entry;
            assign seq_all[g*JSEQ_W+:JSEQ_W] = seq;
            assign wide_all[g] = queue_wide[pos];
            assign err_all[g] = queue_err[pos];
            assign count_all[g*GROUP_W+:GROUP_W] = two ? 2'd2 : 2'd1;
            assign done_all[g] = !two || (entry_next == last);
            assign rd_after_all[g*RING_W+:RING_W] = (rd_sum == size) ? {RING_W{1'b0}} : rd_sum[RING_W-1:0];
            assign reset_all[g] = ring_reset && (ring_reset_queue == GQ[QUEUE_W-1:0]) && (GS != 0);
            assign stale_all[g] = (in_use_all[g*USE_W+:USE_W] != {USE_W{1'b0}}) && ours;

            // Read pointer
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    rd_ptr[g*RING_W+:RING_W] <= {RING_W{1'b0}};
                    entry_ptr[g*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
                    started[g] <= 1'b0;
                end else if (reset_all[g]) begin
                    rd_ptr[g*RING_W+:RING_W] <= {RING_W{1'b0}};
                    started[g] <= 1'b0;
                end else if (take[g]) begin
                    if (discard_all[g] || done_all[g]) begin
                        rd_ptr[g*RING_W+:RING_W] <= rd_after_all[g*RING_W+:RING_W];
                        started[g] <= 1'b0;
                    end else begin
                        entry_ptr[g*ENTRY_W+:ENTRY_W] <= entry + 4'd2;
                        started[g] <= 1'b1;
                    end
                end
            end
        end

        // Offsets first, then indices, then weights
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_queue
            assign queue_req[g] = |want[g*STREAMS+:STREAMS];
            assign take[g*STREAMS] = queue_grant[g] && want[g*STREAMS];
            assign take[g*STREAMS+1] = queue_grant[g] && !want[g*STREAMS] && want[g*STREAMS+1];
            assign take[g*STREAMS+2] = queue_grant[g] && !want[g*STREAMS] && !want[g*STREAMS+1] &&
                                       want[g*STREAMS+2];
            assign clear[g] = !(|stale_all[g*STREAMS+:STREAMS]) && !(s1_valid && (s1_queue == g)) &&
                              !(s2_valid && (s2_queue == g));

            // Row count of the job whose line the queue would read. It is
            // selected from the queue's four job slots ahead of the grant to
            // keep the arbiter out of the row count path.
            wire [JSEQ_W-1:0] first_seq = want[g*STREAMS] ? seq_all[(g*STREAMS)*JSEQ_W+:JSEQ_W] :
                                          want[g*STREAMS+1] ? seq_all[(g*STREAMS+1)*JSEQ_W+:JSEQ_W] :
                                          seq_all[(g*STREAMS+2)*JSEQ_W+:JSEQ_W];
            wire [JOBS_PER_QUEUE*ROWS_W-1:0] job_rows = rows_all[g*JOBS_PER_QUEUE*ROWS_W+:JOBS_PER_QUEUE*ROWS_W];

            assign queue_rows[g*ROWS_W+:ROWS_W] = job_rows[first_seq*ROWS_W+:ROWS_W];
        end
    endgenerate

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (queue_req),
        .advance(queue_any),
        .grant  (queue_grant),
        .any    (queue_any)
    );

    // Granted stream
    reg  [QUEUE_W-1:0]    pick_queue;
    reg  [STREAM_W-1:0]   pick_stream;
    reg  [RING_W-1:0]     pick_pos;
    reg  [RING_W-1:0]     pick_tail_pos;
    reg  [TAIL_W-1:0]     pick_tail;
    reg  [ENTRY_W-1:0]    pick_entry;
    reg  [GROUP_W-1:0]    pick_count;
    reg                   pick_done;
    reg                   pick_discard;
    reg  [JSEQ_W-1:0]     pick_seq;
    reg                   pick_wide;
    reg                   pick_err;
    reg  [ROWS_W-1:0]     pick_rows;
    integer i;
    integer q;
    integer s;
    always @(*) begin
        pick_queue = {QUEUE_W{1'b0}};
        pick_stream = S_OFF;
        pick_pos = {RING_W{1'b0}};
        pick_tail_pos = {RING_W{1'b0}};
        pick_tail = {TAIL_W{1'b0}};
        pick_entry = {ENTRY_W{1'b0}};
        pick_count = {GROUP_W{1'b0}};
        pick_done = 1'b0;
        pick_discard = 1'b0;
        pick_seq = {JSEQ_W{1'b0}};
        pick_wide = 1'b0;
        pick_err = 1'b0;
        pick_rows = {ROWS_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            pick_rows = pick_rows | ({ROWS_W{queue_grant[q]}} & queue_rows[q*ROWS_W+:ROWS_W]);
            for (s = 0; s < STREAMS; s = s + 1) begin
                i = q * STREAMS + s;
                pick_queue = pick_queue | ({QUEUE_W{take[i]}} & q[QUEUE_W-1:0]);
                pick_stream = pick_stream | ({STREAM_W{take[i]}} & s[STREAM_W-1:0]);
                pick_pos = pick_pos | ({RING_W{take[i]}} & pos_all[i*RING_W+:RING_W]);
                pick_tail_pos = pick_tail_pos | ({RING_W{take[i]}} & tail_pos_all[i*RING_W+:RING_W]);
                pick_tail = pick_tail | ({TAIL_W{take[i]}} & tail_all[i*TAIL_W+:TAIL_W]);
                pick_entry = pick_entry | ({ENTRY_W{take[i]}} & entry_all[i*ENTRY_W+:ENTRY_W]);
                pick_count = pick_count | ({GROUP_W{take[i]}} & count_all[i*GROUP_W+:GROUP_W]);
                pick_done = pick_done | (take[i] & done_all[i]);
                pick_discard = pick_discard | (take[i] & discard_all[i]);
                pick_seq = pick_seq | ({JSEQ_W{take[i]}} & seq_all[i*JSEQ_W+:JSEQ_W]);
                pick_wide = pick_wide | (take[i] & wide_all[i]);
                pick_err = pick_err | (take[i] & err_all[i]);
            end
        end
    end

    wire [STAGE_ID_W-1:0] pick_line = {pick_queue, pick_pos};
    wire                  pick_read = queue_any && !pick_discard;

    assign free_valid = queue_any && (pick_discard || pick_done);
    always @(*) begin
        free_queue = pick_queue;
        free_stream = pick_stream;
    end

    // Staging RAM
    emp_ram_1r1w #(
        .WIDTH (LINE_BITS),
        .DEPTH (STAGE_LINES),
        .ADDR_W(STAGE_ID_W)
    ) u_stage (
        .clk  (clk),
        .re   (pick_read),
        .raddr(pick_line),
        .rdata(ram_rdata),
        .we   (rdq_stage_valid),
        .waddr(rdq_stage_line),
        .wdata(rdq_r_data)
    );

    // Line addresses, one word per piece at the ring position of its last
    // line. A piece stays inside a 256-byte block, so a line's address is the
    // word with its low two bits less the line's distance to the tail.
    //
    // The word of a piece is written one cycle after the offer, to keep the
    // RAM off the arbiter path. Its lines land many cycles later. The tail
    // line is freed last, so a word is never rewritten while a line of its
    // piece waits to be read.
    reg                   addr_we;
    reg  [STAGE_ID_W-1:0] addr_waddr;
    reg  [LADDR_W-1:0]    addr_wdata;
    wire [1:0]            alloc_tail_low = alloc_line[1:0] + alloc_count[1:0] - 2'd1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            addr_we <= 1'b0;
        end else begin
            addr_we <= alloc_valid;
        end
    end

    always @(posedge clk) begin
        addr_waddr <= {alloc_queue, alloc_pos + {1'b0, alloc_count} - 1'b1};
        addr_wdata <= {alloc_line[LADDR_W-1:2], alloc_tail_low};
    end

    emp_ram_1r1w #(
        .WIDTH (LADDR_W),
        .DEPTH (STAGE_LINES),
        .ADDR_W(STAGE_ID_W)
    ) u_addr (
        .clk  (clk),
        .re   (pick_read),
        .raddr({pick_queue, pick_tail_pos}),
        .rdata(addr_rdata),
        .we   (addr_we),
        .waddr(addr_waddr),
        .wdata(addr_wdata)
    );

    // Line records, written when a piece is offered, arrival on landing
    generate
        for (g = 0; g < STAGE_LINES; g = g + 1) begin : g_line
            localparam [31:0] LQ = g / STAGE_LINES_PER_QUEUE;
            localparam [31:0] LP = g % STAGE_LINES_PER_QUEUE;
            localparam [STAGE_ID_W-1:0] LINE_ID = g;

            // Place of this line in the offered piece
            wire [RING_W-1:0] place = LP[RING_W-1:0] - alloc_pos;
            wire alloc_here = alloc_valid && (alloc_queue == LQ[QUEUE_W-1:0]) && ({1'b0, place} < {2'b00, alloc_count});
            wire piece_first = (place == {RING_W{1'b0}});
            wire piece_last = ({1'b0, place} == {2'b00, alloc_count} - 1'b1);
            wire land_here = rdq_stage_valid && (rdq_stage_line == LINE_ID);
            wire free_here = free_valid && queue_grant[LQ] && (pick_pos == LP[RING_W-1:0]);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    arrived[g] <= 1'b0;
                end else if (land_here) begin
                    arrived[g] <= 1'b1;
                end else if (free_here) begin
                    arrived[g] <= 1'b0;
                end
            end

            always @(posedge clk) begin
                if (land_here) begin
                    line_err[g] <= rdq_r_err;
                end
                if (alloc_here) begin
                    line_seq[g*JSEQ_W+:JSEQ_W] <= alloc_seq;
                    line_wide[g] <= alloc_wide;
                    line_tail[g*TAIL_W+:TAIL_W] <= alloc_count[TAIL_W-1:0] - place[TAIL_W-1:0] - 1'b1;
                    line_first[g*ENTRY_W+:ENTRY_W] <= (alloc_head && piece_first) ? alloc_first : {ENTRY_W{1'b0}};
                    line_last[g*ENTRY_W+:ENTRY_W] <= (alloc_tail && piece_last) ? alloc_last :
                                                     alloc_wide ? LAST_WIDE : LAST_NARROW;
                end
            end
        end
    endgenerate

    // Stage 1: RAM read, stage 2: entry extract
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid <= 1'b0;
            s2_valid <= 1'b0;
        end else begin
            s1_valid <= pick_read;
            s2_valid <= s1_valid;
        end
    end

    wire [ENTRY_W-1:0] s1_entry1 = s1_entry + 1'b1;
    wire [31:0]        word0 = ram_rdata[{s1_entry, 5'd0}+:32];
    wire [31:0]        word1 = ram_rdata[{s1_entry1, 5'd0}+:32];
    wire [63:0]        dword0 = ram_rdata[{s1_entry[2:0], 6'd0}+:64];
    wire [63:0]        dword1 = ram_rdata[{s1_entry1[2:0], 6'd0}+:64];
    wire [VALUE_W-1:0] s1_value0 = s1_wide ? dword0 : s1_sign ? {{32{word0[31]}}, word0} : {32'd0, word0};
    wire [VALUE_W-1:0] s1_value1 = s1_wide ? dword1 : s1_sign ? {{32{word1[31]}}, word1} : {32'd0, word1};

    always @(posedge clk) begin
        s1_queue <= pick_queue;
        s1_stream <= pick_stream;
        s1_seq <= pick_seq;
        s1_entry <= pick_entry;
        s1_count <= pick_count;
        s1_wide <= pick_wide;
        s1_sign <= (pick_stream != S_WGT);
        s1_err <= pick_err;
        s1_tail <= pick_tail;
        s1_rows <= pick_rows;
        s2_queue <= s1_queue;
        s2_stream <= s1_stream;
        s2_seq <= s1_seq;
        s2_count <= s1_count;
        s2_value0 <= s1_value0;
        s2_value1 <= s1_value1;
        s2_err <= s1_err;
        s2_line_addr <= {addr_rdata[LADDR_W-1:2], addr_rdata[1:0] - s1_tail};
        s2_rows <= s1_rows;
    end

    // Push: bounds check, offset saturation, error lines carry their address
    wire [ADDR_W-1:0] s2_err_addr = {s2_line_addr, {LINE_OFS_W{1'b0}}};
    wire s2_oob0 = (s2_value0[VALUE_W-1:ROWS_W] != {(VALUE_W - ROWS_W) {1'b0}}) || (s2_value0[ROWS_W-1:0] >= s2_rows);
    wire s2_oob1 = (s2_value1[VALUE_W-1:ROWS_W] != {(VALUE_W - ROWS_W) {1'b0}}) || (s2_value1[ROWS_W-1:0] >= s2_rows);
    wire [OFS_W-1:0] s2_offset0 = (s2_value0[VALUE_W-1:COUNT_W] != {(VALUE_W - COUNT_W) {1'b0}}) ?
                                  {1'b1, {COUNT_W{1'b0}}} : {1'b0, s2_value0[COUNT_W-1:0]};
    wire [OFS_W-1:0] s2_offset1 = (s2_value1[VALUE_W-1:COUNT_W] != {(VALUE_W - COUNT_W) {1'b0}}) ?
                                  {1'b1, {COUNT_W{1'b0}}} : {1'b0, s2_value1[COUNT_W-1:0]};

    wire [2*OFF_ENTRY_W-1:0] off_push_data = {
        s2_seq, s2_err, s2_err ? s2_err_addr : {{(ADDR_W - OFS_W) {1'b0}}, s2_offset1},
        s2_seq, s2_err, s2_err ? s2_err_addr : {{(ADDR_W - OFS_W) {1'b0}}, s2_offset0}};
    wire [2*IX_ENTRY_W-1:0] ix_push_data = {
        s2_seq, s2_err, s2_oob1, s2_err ? {{(VALUE_W - ADDR_W) {1'b0}}, s2_err_addr} : s2_value1,
        s2_seq, s2_err, s2_oob0, s2_err ? {{(VALUE_W - ADDR_W) {1'b0}}, s2_err_addr} : s2_value0};
    wire [2*WT_ENTRY_W-1:0] wt_push_data = {
        s2_seq, s2_err, s2_err ? s2_err_addr : {{(ADDR_W - FP_W) {1'b0}}, s2_value1[FP_W-1:0]},
        s2_seq, s2_err, s2_err ? s2_err_addr : {{(ADDR_W - FP_W) {1'b0}}, s2_value0[FP_W-1:0]}};

    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_buf
            wire hit = s2_valid && (s2_queue == g);

            emp_idx_buf #(
                .WIDTH   (OFF_ENTRY_W),
                .DEPTH   (ENTRY_DEPTH),
                .CNT_W   (ENTRY_CNT_W),
                .PUSH_MAX(GROUP),
                .PUSH_W  (GROUP_W)
            ) u_off (
                .clk       (clk),
                .rst_n     (rst_n),
                .push_count((hit && (s2_stream == S_OFF)) ? s2_count : {GROUP_W{1'b0}}),
                .push_data (off_push_data),
                .pop       (off_pop[g]),
                .head_valid(off_valid[g]),
                .head_data (off_head[g*OFF_ENTRY_W+:OFF_ENTRY_W]),
                .count     (used_all[(g*STREAMS+0)*ENTRY_CNT_W+:ENTRY_CNT_W])
            );

            emp_idx_buf #(
                .WIDTH   (IX_ENTRY_W),
                .DEPTH   (ENTRY_DEPTH),
                .CNT_W   (ENTRY_CNT_W),
                .PUSH_MAX(GROUP),
                .PUSH_W  (GROUP_W)
            ) u_ix (
                .clk       (clk),
                .rst_n     (rst_n),
                .push_count((hit && (s2_stream == S_IDX)) ? s2_count : {GROUP_W{1'b0}}),
                .push_data (ix_push_data),
                .pop       (ix_pop[g]),
                .head_valid(ix_valid[g]),
                .head_data (ix_head[g*IX_ENTRY_W+:IX_ENTRY_W]),
                .count     (used_all[(g*STREAMS+1)*ENTRY_CNT_W+:ENTRY_CNT_W])
            );

            emp_idx_buf #(
                .WIDTH   (WT_ENTRY_W),
                .DEPTH   (ENTRY_DEPTH),
                .CNT_W   (ENTRY_CNT_W),
                .PUSH_MAX(GROUP),
                .PUSH_W  (GROUP_W)
            ) u_wt (
                .clk       (clk),
                .rst_n     (rst_n),
                .push_count((hit && (s2_stream == S_WGT)) ? s2_count : {GROUP_W{1'b0}}),
                .push_data (wt_push_data),
                .pop       (wt_pop[g]),
                .head_valid(wt_valid[g]),
                .head_data (wt_head[g*WT_ENTRY_W+:WT_ENTRY_W]),
                .count     (used_all[(g*STREAMS+2)*ENTRY_CNT_W+:ENTRY_CNT_W])
            );
        end
    endgenerate

endmodule
