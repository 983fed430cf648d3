// Array read issue. Every queue has three streams (offsets, indices, weights),
// each a ring of staging lines inside the queue's 16. A stream reads ahead in
// line-aligned pieces of up to four lines that stay inside one 256-byte block
// and inside its ring, and only once the whole piece has free lines. One read
// is offered on idx_rd_* at a time, picked round robin between queues.
module emp_idx_fetch (
    clk,
    rst_n,
    run,
    wsum,
    job_domain,
    setup_valid,
    setup_queue,
    setup_stream,
    setup_line,
    setup_lines,
    flush,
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
    next_line_all,
    in_use_all,
    reads_idle
);

`include "emp_defs.vh"

    localparam STREAMS = 3;
    localparam NUM_STREAMS = NUM_QUEUES * STREAMS;
    localparam STREAM_W = 2;
    localparam LADDR_W = ADDR_W - LINE_OFS_W;
    localparam LINES_W = 23;
    localparam RING_W = 4;
    localparam USE_W = 5;
    localparam [USE_W-1:0] OFF_LINES = 5'd4;
    localparam [USE_W-1:0] IDX_LINES = 5'd12;
    localparam [USE_W-1:0] IDX_LINES_WSUM = 5'd8;
    localparam [USE_W-1:0] WGT_LINES = 5'd4;
    localparam [RING_W-1:0] OFF_BASE = 4'd0;
    localparam [RING_W-1:0] IDX_BASE = 4'd4;
    localparam [RING_W-1:0] WGT_BASE = 4'd12;
    localparam [CTL_BEATS_W-1:0] GROUP_BEATS = 3'd4;

    input  wire                             clk;
    input  wire                             rst_n;
    input  wire [NUM_QUEUES-1:0]            run;
    input  wire [NUM_QUEUES-1:0]            wsum;
    input  wire [NUM_QUEUES*DOMAIN_W-1:0]   job_domain;
    input  wire                             setup_valid;
    input  wire [QUEUE_W-1:0]               setup_queue;
    input  wire [STREAM_W-1:0]              setup_stream;
    input  wire [LADDR_W-1:0]               setup_line;
    input  wire [LINES_W-1:0]               setup_lines;
    input  wire [NUM_QUEUES-1:0]            flush;
    input  wire                             free_valid;
    input  wire [QUEUE_W-1:0]               free_queue;
    input  wire [STREAM_W-1:0]              free_stream;
    input  wire                             land_valid;
    input  wire [QUEUE_W-1:0]               land_queue;
    output reg                              idx_rd_valid;
    input  wire                             sched_idx_rd_ready;
    output reg  [QUEUE_W-1:0]               idx_rd_queue;
    output reg  [DOMAIN_W-1:0]              idx_rd_domain;
    output reg  [ADDR_W-1:0]                idx_rd_addr;
    output reg  [CTL_BEATS_W-1:0]           idx_rd_beats;
    output reg  [STAGE_ID_W-1:0]            idx_rd_sline;
    output wire [NUM_STREAMS*LADDR_W-1:0]   next_line_all;
    output wire [NUM_STREAMS*USE_W-1:0]     in_use_all;
    output wire [NUM_QUEUES-1:0]            reads_idle;

    // Stream state
    reg  [NUM_STREAMS-1:0] active;
    reg  [LADDR_W-1:0]     next_line[0:NUM_STREAMS-1];
    reg  [LINES_W-1:0]     lines_left[0:NUM_STREAMS-1];
    reg  [RING_W-1:0]      wr_ptr[0:NUM_STREAMS-1];
    reg  [USE_W-1:0]       in_use[0:NUM_STREAMS-1];
    reg  [USE_W-1:0]       pending[0:NUM_QUEUES-1];

    // Per stream piece size and request
    wire [NUM_STREAMS-1:0]             want_req;
    wire [NUM_STREAMS*CTL_BEATS_W-1:0] want_all;
    wire [NUM_STREAMS*RING_W-1:0]      sline_all;
    wire [NUM_STREAMS-1:0]             take;
    wire [NUM_STREAMS*CTL_BEATS_W-1:0] step_all;
    wire [NUM_STREAMS*RING_W-1:0]      wr_after_all;
    wire [NUM_STREAMS-1:0]             freed_all;
    wire [NUM_STREAMS-1:0]             setup_all;
    wire [NUM_STREAMS-1:0]             flush_all;

    wire [NUM_QUEUES-1:0] landed;
    wire [NUM_QUEUES*USE_W-1:0] issued;
    wire [NUM_QUEUES-1:0] queue_req;
    wire [NUM_QUEUES-1:0] queue_grant;
    wire                  queue_any;
    wire                  load = queue_any && (!idx_rd_valid || sched_idx_rd_ready);

    // Granted stream
    reg  [QUEUE_W-1:0]     pick_queue;
    reg  [DOMAIN_W-1:0]    pick_domain;
    reg  [LADDR_W-1:0]     pick_line;
    reg  [CTL_BEATS_W-1:0] pick_beats;
    reg  [RING_W-1:0]      pick_sline;

    genvar g;
    generate
        for (g = 0; g < NUM_STREAMS; g = g + 1) begin : g_stream
            localparam [31:0] GQ = g / STREAMS;
            localparam [31:0] GS = g % STREAMS;

            wire [USE_W-1:0] size = (GS == 0) ? OFF_LINES :
                                    (GS == 1) ? (wsum[GQ] ? IDX_LINES_WSUM : IDX_LINES) : WGT_LINES;
            wire [RING_W-1:0] base = (GS == 0) ? OFF_BASE : (GS == 1) ? IDX_BASE : WGT_BASE;
            wire [USE_W-1:0] room = size - {1'b0, wr_ptr[g]};
            wire [CTL_BEATS_W-1:0] to_block = GROUP_BEATS - {1'b0, next_line[g][1:0]};
            wire [CTL_BEATS_W-1:0] to_end = (lines_left[g] < {{(LINES_W - 3) {1'b0}}, GROUP_BEATS}) ?
                                            lines_left[g][CTL_BEATS_W-1:0] : GROUP_BEATS;
            wire [CTL_BEATS_W-1:0] want_a = (to_end < to_block) ? to_end : to_block;
            wire [CTL_BEATS_W-1:0] want = ({2'b00, want_a} < room) ? want_a : room[CTL_BEATS_W-1:0];
            wire [USE_W-1:0] free_lines = size - in_use[g];

            wire [CTL_BEATS_W-1:0] step = (load && take[g]) ? want : {CTL_BEATS_W{1'b0}};
            wire [USE_W-1:0] wr_sum = {1'b0, wr_ptr[g]} + {2'b00, step};

            assign step_all[g*CTL_BEATS_W+:CTL_BEATS_W] = step;
            assign wr_after_all[g*RING_W+:RING_W] = (wr_sum == size) ? {RING_W{1'b0}} : wr_sum[RING_W-1:0];
            assign freed_all[g] = free_valid && (free_queue == GQ[QUEUE_W-1:0]) &&
                                  (free_stream == GS[STREAM_W-1:0]);
            assign setup_all[g] = setup_valid && (setup_queue == GQ[QUEUE_W-1:0]) &&
                                  (setup_stream == GS[STREAM_W-1:0]);
            assign flush_all[g] = flush[GQ];
            assign want_req[g] = run[GQ] && active[g] && (lines_left[g] != {LINES_W{1'b0}}) &&
                                 (free_lines >= {2'b00, want});
            assign want_all[g*CTL_BEATS_W+:CTL_BEATS_W] = want;
            assign sline_all[g*RING_W+:RING_W] = base + wr_ptr[g];
            assign next_line_all[g*LADDR_W+:LADDR_W] = next_line[g];
            assign in_use_all[g*USE_W+:USE_W] = in_use[g];
        end

        // Offsets first, then indices, then weights
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_queue
            assign queue_req[g] = |want_req[g*STREAMS+:STREAMS];
            assign take[g*STREAMS] = queue_grant[g] && want_req[g*STREAMS];
            assign take[g*STREAMS+1] = queue_grant[g] && !want_req[g*STREAMS] && want_req[g*STREAMS+1];
            assign take[g*STREAMS+2] = queue_grant[g] && !want_req[g*STREAMS] &&
                                       !want_req[g*STREAMS+1] && want_req[g*STREAMS+2];
            assign reads_idle[g] = (pending[g] == {USE_W{1'b0}});
            assign landed[g] = land_valid && (land_queue == g);
            assign issued[g*USE_W+:USE_W] = (load && queue_grant[g]) ? {2'b00, pick_beats} : {USE_W{1'b0}};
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

    // Granted stream
    always @(*) begin
        pick_queue = {QUEUE_W{1'b0}};
        pick_domain = {DOMAIN_W{1'b0}};
        pick_line = {LADDR_W{1'b0}};
        pick_beats = {CTL_BEATS_W{1'b0}};
        pick_sline = {RING_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            for (s = 0; s < STREAMS; s = s + 1) begin
                i = q * STREAMS + s;
                if (take[i]) begin
                    pick_queue = q[QUEUE_W-1:0];
                    pick_domain = job_domain[q*DOMAIN_W+:DOMAIN_W];
                    pick_line = next_line[i];
                    pick_beats = want_all[i*CTL_BEATS_W+:CTL_BEATS_W];
                    pick_sline = sline_all[i*RING_W+:RING_W];
                end
            end
        end
    end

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
            idx_rd_queue <= pick_queue;
            idx_rd_domain <= pick_domain;
            idx_rd_addr <= {pick_line, {LINE_OFS_W{1'b0}}};
            idx_rd_beats <= pick_beats;
            idx_rd_sline <= {pick_queue, pick_sline};
        end
    end

    // Ring pointers and line counts
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (i = 0; i < NUM_STREAMS; i = i + 1) begin
                active[i] <= 1'b0;
                next_line[i] <= {LADDR_W{1'b0}};
                lines_left[i] <= {LINES_W{1'b0}};
                wr_ptr[i] <= {RING_W{1'b0}};
                in_use[i] <= {USE_W{1'b0}};
            end
        end else begin
            for (i = 0; i < NUM_STREAMS; i = i + 1) begin
                if (flush_all[i]) begin
                    active[i] <= 1'b0;
                    lines_left[i] <= {LINES_W{1'b0}};
                    wr_ptr[i] <= {RING_W{1'b0}};
                    in_use[i] <= {USE_W{1'b0}};
                end else if (setup_all[i]) begin
                    active[i] <= 1'b1;
                    next_line[i] <= setup_line;
                    lines_left[i] <= setup_lines;
                    wr_ptr[i] <= {RING_W{1'b0}};
                    in_use[i] <= {USE_W{1'b0}};
                end else begin
                    next_line[i] <= next_line[i] +
                                    {{(LADDR_W - CTL_BEATS_W) {1'b0}}, step_all[i*CTL_BEATS_W+:CTL_BEATS_W]};
                    lines_left[i] <= lines_left[i] -
                                     {{(LINES_W - CTL_BEATS_W) {1'b0}}, step_all[i*CTL_BEATS_W+:CTL_BEATS_W]};
                    wr_ptr[i] <= wr_after_all[i*RING_W+:RING_W];
                    in_use[i] <= in_use[i] + {2'b00, step_all[i*CTL_BEATS_W+:CTL_BEATS_W]} -
                                 {{(USE_W - 1) {1'b0}}, freed_all[i]};
                end
            end
        end
    end

    // Lines in flight per queue, from offer to landing
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (q = 0; q < NUM_QUEUES; q = q + 1) begin
                pending[q] <= {USE_W{1'b0}};
            end
        end else begin
            for (q = 0; q < NUM_QUEUES; q = q + 1) begin
                pending[q] <= pending[q] + issued[q*USE_W+:USE_W] - {{(USE_W - 1) {1'b0}}, landed[q]};
            end
        end
    end

endmodule
