// Staging lines and entry buffers. Array beats land in the staging RAM and
// mark their line arrived. A shared three-stage pipeline reads one entry per
// cycle out of an arrived line (round robin between queues, offsets first),
// checks it and pushes it into the stream's small entry buffer. A line is
// handed back to its ring once its last entry has been read.
module emp_idx_fill (
    clk,
    rst_n,
    run,
    wsum,
    idx64,
    off64,
    rows,
    setup_valid,
    setup_queue,
    setup_stream,
    setup_entry,
    flush,
    rdq_stage_valid,
    rdq_stage_line,
    rdq_r_data,
    rdq_r_err,
    next_line_all,
    in_use_all,
    free_valid,
    free_queue,
    free_stream,
    off_pop,
    ix_pop,
    wt_pop,
    off_valid,
    off_err,
    off_data,
    ix_valid,
    ix_err,
    ix_oob,
    ix_data,
    wt_valid,
    wt_err,
    wt_data,
    busy
);

`include "emp_defs.vh"

    localparam STREAMS = 3;
    localparam NUM_STREAMS = NUM_QUEUES * STREAMS;
    localparam STREAM_W = 2;
    localparam [STREAM_W-1:0] S_OFF = 2'd0;
    localparam [STREAM_W-1:0] S_IDX = 2'd1;
    localparam [STREAM_W-1:0] S_WGT = 2'd2;
    localparam LADDR_W = ADDR_W - LINE_OFS_W;
    localparam RING_W = 4;
    localparam USE_W = 5;
    localparam ENTRY_W = 4;
    localparam OFS_W = COUNT_W + 1;
    localparam VALUE_W = 64;
    localparam [USE_W-1:0] OFF_LINES = 5'd4;
    localparam [USE_W-1:0] IDX_LINES = 5'd12;
    localparam [USE_W-1:0] IDX_LINES_WSUM = 5'd8;
    localparam [USE_W-1:0] WGT_LINES = 5'd4;
    localparam [RING_W-1:0] OFF_BASE = 4'd0;
    localparam [RING_W-1:0] IDX_BASE = 4'd4;
    localparam [RING_W-1:0] WGT_BASE = 4'd12;

    // Entry buffers: {err, data} and {err, oob, data}
    localparam OFF_BUF_W = 1 + ADDR_W;
    localparam IX_BUF_W = 2 + VALUE_W;
    localparam WT_BUF_W = 1 + ADDR_W;
    localparam CNT_W = 2;
    localparam [CNT_W+1:0] OFF_DEPTH = 4'd2;
    localparam [CNT_W+1:0] IX_DEPTH = 4'd3;
    localparam [CNT_W+1:0] WT_DEPTH = 4'd3;

    input  wire                             clk;
    input  wire                             rst_n;
    input  wire [NUM_QUEUES-1:0]            run;
    input  wire [NUM_QUEUES-1:0]            wsum;
    input  wire [NUM_QUEUES-1:0]            idx64;
    input  wire [NUM_QUEUES-1:0]            off64;
    input  wire [NUM_QUEUES*ROWS_W-1:0]     rows;
    input  wire                             setup_valid;
    input  wire [QUEUE_W-1:0]               setup_queue;
    input  wire [STREAM_W-1:0]              setup_stream;
    input  wire [ENTRY_W-1:0]               setup_entry;
    input  wire [NUM_QUEUES-1:0]            flush;
    input  wire                             rdq_stage_valid;
    input  wire [STAGE_ID_W-1:0]            rdq_stage_line;
    input  wire [LINE_BITS-1:0]             rdq_r_data;
    input  wire                             rdq_r_err;
    input  wire [NUM_STREAMS*LADDR_W-1:0]   next_line_all;
    input  wire [NUM_STREAMS*USE_W-1:0]     in_use_all;
    output wire                             free_valid;
    output reg  [QUEUE_W-1:0]               free_queue;
    output reg  [STREAM_W-1:0]              free_stream;
    input  wire [NUM_QUEUES-1:0]            off_pop;
    input  wire [NUM_QUEUES-1:0]            ix_pop;
    input  wire [NUM_QUEUES-1:0]            wt_pop;
    output wire [NUM_QUEUES-1:0]            off_valid;
    output wire [NUM_QUEUES-1:0]            off_err;
    output wire [NUM_QUEUES*ADDR_W-1:0]     off_data;
    output wire [NUM_QUEUES-1:0]            ix_valid;
    output wire [NUM_QUEUES-1:0]            ix_err;
    output wire [NUM_QUEUES-1:0]            ix_oob;
    output wire [NUM_QUEUES*VALUE_W-1:0]    ix_data;
    output wire [NUM_QUEUES-1:0]            wt_valid;
    output wire [NUM_QUEUES-1:0]            wt_err;
    output wire [NUM_QUEUES*ADDR_W-1:0]     wt_data;
    output wire [NUM_QUEUES-1:0]            busy;

    // Landing flags per staging line
    reg  [STAGE_LINES-1:0] arrived;
    reg  [STAGE_LINES-1:0] line_err;

    // Read side of each stream
    reg  [NUM_STREAMS-1:0] active;
    reg  [RING_W-1:0]      rd_ptr[0:NUM_STREAMS-1];
    reg  [ENTRY_W-1:0]     entry_ptr[0:NUM_STREAMS-1];

    // Pipeline stages
    reg                    s1_valid;
    reg  [QUEUE_W-1:0]     s1_queue;
    reg  [STREAM_W-1:0]    s1_stream;
    reg  [ENTRY_W-1:0]     s1_entry;
    reg                    s1_wide;
    reg                    s1_sign;
    reg                    s1_err;
    reg  [LADDR_W-1:0]     s1_next_line;
    reg  [USE_W-1:0]       s1_in_use;
    reg                    s2_valid;
    reg  [QUEUE_W-1:0]     s2_queue;
    reg  [STREAM_W-1:0]    s2_stream;
    reg  [VALUE_W-1:0]     s2_value;
    reg                    s2_err;
    reg  [ADDR_W-1:0]      s2_line_addr;

    wire [LINE_BITS-1:0]   ram_rdata;

    wire [NUM_STREAMS-1:0]             want;
    wire [NUM_STREAMS-1:0]             take;
    wire [NUM_STREAMS*STAGE_ID_W-1:0]  line_all;
    wire [NUM_STREAMS-1:0]             wide_all;
    wire [NUM_STREAMS-1:0]             last_all;
    wire [NUM_STREAMS*RING_W-1:0]      rd_after_all;
    wire [NUM_STREAMS-1:0]             setup_all;
    wire [NUM_STREAMS-1:0]             flush_all;
    wire [NUM_STREAMS*CNT_W-1:0]       count_all;
    wire [NUM_QUEUES-1:0]              queue_req;
    wire [NUM_QUEUES-1:0]              queue_grant;
    wire                               queue_any;

    genvar g;
    generate
        for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_stream
            localparam [31:0] GQ = g / STREAMS;
            localparam [31:0] GS = g % STREAMS;

            wire [USE_W-1:0] size = (GS == 0) ? OFF_LINES :
                                    (GS == 1) ? (wsum[GQ] ? IDX_LINES_WSUM : IDX_LINES) : WGT_LINES;
            wire [RING_W-1:0] base = (GS == 0) ? OFF_BASE : (GS == 1) ? IDX_BASE : WGT_BASE;
            wire [STAGE_ID_W-1:0] line = {GQ[QUEUE_W-1:0], base + rd_ptr[g]};
            wire wide = (GS == 0) ? off64[GQ] : (GS == 1) ? idx64[GQ] : 1'b0;
            wire [CNT_W+1:0] depth = (GS == 0) ? OFF_DEPTH : (GS == 1) ? IX_DEPTH : WT_DEPTH;
            wire [CNT_W+1:0] held = {2'b00, count_all[g*CNT_W+:CNT_W]} +
                                    {3'b000, s1_valid && (s1_queue == GQ[QUEUE_W-1:0]) &&
                                             (s1_stream == GS[STREAM_W-1:0])} +
                                    {3'b000, s2_valid && (s2_queue == GQ[QUEUE_W-1:0]) &&
                                             (s2_stream == GS[STREAM_W-1:0])};
            wire [USE_W-1:0] rd_sum = {1'b0, rd_ptr[g]} + 1'b1;

            assign want[g] = run[GQ] && active[g] && arrived[line] && (held < depth);
            assign line_all[g*STAGE_ID_W+:STAGE_ID_W] = line;
            assign wide_all[g] = wide;
            assign last_all[g] = wide ? (entry_ptr[g][2:0] == 3'd7) : (entry_ptr[g] == 4'd15);
            assign rd_after_all[g*RING_W+:RING_W] = (rd_sum == size) ? {RING_W{1'b0}} : rd_sum[RING_W-1:0];
            assign setup_all[g] = setup_valid && (setup_queue == GQ[QUEUE_W-1:0]) &&
                                  (setup_stream == GS[STREAM_W-1:0]);
            assign flush_all[g] = flush[GQ];
        end

        // Offsets first, then indices, then weights
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_queue
            assign queue_req[g] = |want[g*STREAMS+:STREAMS];
            assign take[g*STREAMS] = queue_grant[g] && want[g*STREAMS];
            assign take[g*STREAMS+1] = queue_grant[g] && !want[g*STREAMS] && want[g*STREAMS+1];
            assign take[g*STREAMS+2] = queue_grant[g] && !want[g*STREAMS] && !want[g*STREAMS+1] &&
                                       want[g*STREAMS+2];
            assign busy[g] = (s1_valid && (s1_queue == g)) || (s2_valid && (s2_queue == g));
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
    reg  [STAGE_ID_W-1:0] pick_line;
    reg  [ENTRY_W-1:0]    pick_entry;
    reg                   pick_wide;
    reg                   pick_last;
    reg  [LADDR_W-1:0]    pick_next_line;
    reg  [USE_W-1:0]      pick_in_use;
    integer i;
    integer q;
    integer s;
    always @(*) begin
        pick_queue = {QUEUE_W{1'b0}};
        pick_stream = S_OFF;
        pick_line = {STAGE_ID_W{1'b0}};
        pick_entry = {ENTRY_W{1'b0}};
        pick_wide = 1'b0;
        pick_last = 1'b0;
        pick_next_line = {LADDR_W{1'b0}};
        pick_in_use = {USE_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            for (s = 0; s < STREAMS; s = s + 1) begin
                i = q * STREAMS + s;
                if (take[i]) begin
                    pick_queue = q[QUEUE_W-1:0];
                    pick_stream = s[STREAM_W-1:0];
                    pick_line = line_all[i*STAGE_ID_W+:STAGE_ID_W];
                    pick_entry = entry_ptr[i];
                    pick_wide = wide_all[i];
                    pick_last = last_all[i];
                    pick_next_line = next_line_all[i*LADDR_W+:LADDR_W];
                    pick_in_use = in_use_all[i*USE_W+:USE_W];
                end
            end
        end
    end

    assign free_valid = queue_any && pick_last;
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
        .re   (queue_any),
        .raddr(pick_line),
        .rdata(ram_rdata),
        .we   (rdq_stage_valid),
        .waddr(rdq_stage_line),
        .wdata(rdq_r_data)
    );

    // Landing flags
    reg [STAGE_LINES-1:0] arrived_next;
    always @(*) begin
        arrived_next = arrived;
        if (free_valid) begin
            arrived_next[pick_line] = 1'b0;
        end
        if (rdq_stage_valid) begin
            arrived_next[rdq_stage_line] = 1'b1;
        end
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            if (flush[q]) begin
                arrived_next[q*STAGE_LINES_PER_QUEUE+:STAGE_LINES_PER_QUEUE] = {STAGE_LINES_PER_QUEUE{1'b0}};
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            arrived <= {STAGE_LINES{1'b0}};
        end else begin
            arrived <= arrived_next;
        end
    end

    always @(posedge clk) begin
        if (rdq_stage_valid) begin
            line_err[rdq_stage_line] <= rdq_r_err;
        end
    end

    // Read pointers
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (i = 0; i < NUM_STREAMS; i = i + 1) begin
                active[i] <= 1'b0;
                rd_ptr[i] <= {RING_W{1'b0}};
                entry_ptr[i] <= {ENTRY_W{1'b0}};
            end
        end else begin
            for (i = 0; i < NUM_STREAMS; i = i + 1) begin
                if (flush_all[i]) begin
                    active[i] <= 1'b0;
                end else if (setup_all[i]) begin
                    active[i] <= 1'b1;
                    rd_ptr[i] <= {RING_W{1'b0}};
                    entry_ptr[i] <= setup_entry;
                end else if (take[i]) begin
                    entry_ptr[i] <= last_all[i] ? {ENTRY_W{1'b0}} : entry_ptr[i] + 1'b1;
                    if (last_all[i]) begin
                        rd_ptr[i] <= rd_after_all[i*RING_W+:RING_W];
                    end
                end
            end
        end
    end

    // Stage 1: RAM read, stage 2: entry extract
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid <= 1'b0;
            s2_valid <= 1'b0;
        end else begin
            s1_valid <= queue_any;
            s2_valid <= s1_valid;
        end
    end

    wire [31:0]        word32 = ram_rdata[{s1_entry, 5'd0}+:32];
    wire [63:0]        word64 = ram_rdata[{s1_entry[2:0], 6'd0}+:64];
    wire [VALUE_W-1:0] s1_value = s1_wide ? word64 :
                                  s1_sign ? {{32{word32[31]}}, word32} : {32'd0, word32};
    wire [LADDR_W-1:0] s1_line = s1_next_line - {{(LADDR_W - USE_W) {1'b0}}, s1_in_use};

    always @(posedge clk) begin
        s1_queue <= pick_queue;
        s1_stream <= pick_stream;
        s1_entry <= pick_entry;
        s1_wide <= pick_wide;
        s1_sign <= (pick_stream != S_WGT);
        s1_err <= line_err[pick_line];
        s1_next_line <= pick_next_line;
        s1_in_use <= pick_in_use;
        s2_queue <= s1_queue;
        s2_stream <= s1_stream;
        s2_value <= s1_value;
        s2_err <= s1_err;
        s2_line_addr <= {s1_line, {LINE_OFS_W{1'b0}}};
    end

    // Stage 3: bounds check and push
    wire [ROWS_W-1:0] s2_rows = rows[s2_queue*ROWS_W+:ROWS_W];
    wire s2_oob = (s2_value[VALUE_W-1:ROWS_W] != {(VALUE_W - ROWS_W) {1'b0}}) ||
                  (s2_value[ROWS_W-1:0] >= s2_rows);
    // Offsets are kept as 25 bits, with every value past 2^24 - 1 (negative included) as 2^24
    wire [OFS_W-1:0] s2_offset = (s2_value[VALUE_W-1:COUNT_W] != {(VALUE_W - COUNT_W) {1'b0}}) ?
                                 {1'b1, {COUNT_W{1'b0}}} : {1'b0, s2_value[COUNT_W-1:0]};

    wire [OFF_BUF_W-1:0] off_push_data = {s2_err, s2_err ? s2_line_addr : {{(ADDR_W - OFS_W) {1'b0}}, s2_offset}};
    wire [IX_BUF_W-1:0]  ix_push_data = {s2_err, s2_oob,
                                         s2_err ? {{(VALUE_W - ADDR_W) {1'b0}}, s2_line_addr} : s2_value};
    wire [WT_BUF_W-1:0]  wt_push_data = {s2_err, s2_err ? s2_line_addr :
                                                  {{(ADDR_W - FP_W) {1'b0}}, s2_value[FP_W-1:0]}};

    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_buf
            wire [OFF_BUF_W-1:0] off_head;
            wire [IX_BUF_W-1:0]  ix_head;
            wire [WT_BUF_W-1:0]  wt_head;
            wire                 hit = s2_valid && (s2_queue == g);

            emp_idx_buf #(
                .WIDTH(OFF_BUF_W),
                .DEPTH(2),
                .CNT_W(CNT_W)
            ) u_off (
                .clk       (clk),
                .rst_n     (rst_n),
                .flush     (flush[g]),
                .push      (hit && (s2_stream == S_OFF)),
                .push_data (off_push_data),
                .pop       (off_pop[g]),
                .head_valid(off_valid[g]),
                .head_data (off_head),
                .count     (count_all[(g*STREAMS+0)*CNT_W+:CNT_W])
            );

            emp_idx_buf #(
                .WIDTH(IX_BUF_W),
                .DEPTH(3),
                .CNT_W(CNT_W)
            ) u_ix (
                .clk       (clk),
                .rst_n     (rst_n),
                .flush     (flush[g]),
                .push      (hit && (s2_stream == S_IDX)),
                .push_data (ix_push_data),
                .pop       (ix_pop[g]),
                .head_valid(ix_valid[g]),
                .head_data (ix_head),
                .count     (count_all[(g*STREAMS+1)*CNT_W+:CNT_W])
            );

            emp_idx_buf #(
                .WIDTH(WT_BUF_W),
                .DEPTH(3),
                .CNT_W(CNT_W)
            ) u_wt (
                .clk       (clk),
                .rst_n     (rst_n),
                .flush     (flush[g]),
                .push      (hit && (s2_stream == S_WGT)),
                .push_data (wt_push_data),
                .pop       (wt_pop[g]),
                .head_valid(wt_valid[g]),
                .head_data (wt_head),
                .count     (count_all[(g*STREAMS+2)*CNT_W+:CNT_W])
            );

            assign off_err[g] = off_head[OFF_BUF_W-1];
            assign off_data[g*ADDR_W+:ADDR_W] = off_head[ADDR_W-1:0];
            assign ix_err[g] = ix_head[IX_BUF_W-1];
            assign ix_oob[g] = ix_head[IX_BUF_W-2];
            assign ix_data[g*VALUE_W+:VALUE_W] = ix_head[VALUE_W-1:0];
            assign wt_err[g] = wt_head[WT_BUF_W-1];
            assign wt_data[g*ADDR_W+:ADDR_W] = wt_head[ADDR_W-1:0];
        end
    endgenerate

endmodule
