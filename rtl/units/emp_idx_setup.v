// Stream setup, shared by all queues. Each queue has at most one request in
// the pipeline: a splitter load (the job's counts and mode) or the start of
// one of its array streams. The job's array fields are read from the array
// RAM by job slot, and a stream gets its first line, line count and first
// and last entry.
module emp_idx_setup (
    clk,
    rst_n,
    job_we,
    job_waddr,
    job_wdata,
    load_req,
    off_req,
    idx_req,
    wgt_req,
    load_seq,
    off_seq,
    pend_seq,
    pend_start,
    load_ack,
    off_ack,
    idx_ack,
    wgt_ack,
    drain,
    walk_seq,
    wr_valid,
    wr_queue,
    wr_stream,
    wr_seq,
    wr_line,
    wr_lines,
    wr_first,
    wr_last,
    wr_wide,
    wr_wsum,
    job_valid,
    job_queue,
    job_seq,
    job_num_bags,
    job_num_indices,
    job_mode,
    job_bad,
    busy
);

    `include "emp_defs.vh"
    `include "emp_idx_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire job_we;
    input wire [JSLOT_W-1:0] job_waddr;
    input wire [ARR_W-1:0] job_wdata;
    input wire [NUM_QUEUES-1:0] load_req;
    input wire [NUM_QUEUES-1:0] off_req;
    input wire [NUM_QUEUES-1:0] idx_req;
    input wire [NUM_QUEUES-1:0] wgt_req;
    input wire [NUM_QUEUES*JSEQ_W-1:0] load_seq;
    input wire [NUM_QUEUES*JSEQ_W-1:0] off_seq;
    input wire [NUM_QUEUES*JSEQ_W-1:0] pend_seq;
    input wire [NUM_QUEUES*OFS_W-1:0] pend_start;
    output wire [NUM_QUEUES-1:0] load_ack;
    output wire [NUM_QUEUES-1:0] off_ack;
    output wire [NUM_QUEUES-1:0] idx_ack;
    output wire [NUM_QUEUES-1:0] wgt_ack;
    input wire [NUM_QUEUES-1:0] drain;
    input wire [NUM_QUEUES*JSEQ_W-1:0] walk_seq;
    output wire wr_valid;
    output wire [QUEUE_W-1:0] wr_queue;
    output wire [STREAM_W-1:0] wr_stream;
    output wire [JSEQ_W-1:0] wr_seq;
    output wire [LADDR_W-1:0] wr_line;
    output wire [LINES_W-1:0] wr_lines;
    output wire [ENTRY_W-1:0] wr_first;
    output wire [ENTRY_W-1:0] wr_last;
    output wire wr_wide;
    output wire wr_wsum;
    output wire job_valid;
    output wire [QUEUE_W-1:0] job_queue;
    output wire [JSEQ_W-1:0] job_seq;
    output wire [COUNT_W-1:0] job_num_bags;
    output wire [COUNT_W-1:0] job_num_indices;
    output wire [MODE_W-1:0] job_mode;
    output wire job_bad;
    output wire [NUM_QUEUES-1:0] busy;

    localparam SPAN_W = OFS_W + 3;
    localparam KIND_LOAD = 2'd3;

    // Pick a queue, then one of its requests
    wire [NUM_QUEUES-1:0] queue_req;
    wire [NUM_QUEUES-1:0] queue_grant;
    wire                  queue_any;

    genvar g;
    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_req
            assign queue_req[g] = (load_req[g] || off_req[g] || idx_req[g] || wgt_req[g]) && !busy[g];
            assign load_ack[g] = queue_grant[g] && load_req[g];
            assign off_ack[g] = queue_grant[g] && !load_req[g] && off_req[g];
            assign idx_ack[g] = queue_grant[g] && !load_req[g] && !off_req[g] && idx_req[g];
            assign wgt_ack[g] = queue_grant[g] && !load_req[g] && !off_req[g] && !idx_req[g] && wgt_req[g];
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

    // Request kind and job of each queue
    reg  [NUM_QUEUES*2-1:0]      kind_all;
    reg  [NUM_QUEUES*JSEQ_W-1:0] seq_all;
    integer q;
    always @(*) begin
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            if (load_req[q]) begin
                kind_all[q*2+:2] = KIND_LOAD;
                seq_all[q*JSEQ_W+:JSEQ_W] = load_seq[q*JSEQ_W+:JSEQ_W];
            end else if (off_req[q]) begin
                kind_all[q*2+:2] = S_OFF;
                seq_all[q*JSEQ_W+:JSEQ_W] = off_seq[q*JSEQ_W+:JSEQ_W];
            end else begin
                kind_all[q*2+:2] = idx_req[q] ? S_IDX : S_WGT;
                seq_all[q*JSEQ_W+:JSEQ_W] = pend_seq[q*JSEQ_W+:JSEQ_W];
            end
        end
    end

    reg  [QUEUE_W-1:0]  pick_queue;
    reg  [1:0]          pick_kind;
    reg  [JSEQ_W-1:0]   pick_seq;
    reg  [OFS_W-1:0]    pick_start;
    always @(*) begin
        pick_queue = {QUEUE_W{1'b0}};
        pick_kind = 2'd0;
        pick_seq = {JSEQ_W{1'b0}};
        pick_start = {OFS_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            pick_queue = pick_queue | ({QUEUE_W{queue_grant[q]}} & q[QUEUE_W-1:0]);
            pick_kind = pick_kind | ({2{queue_grant[q]}} & kind_all[q*2+:2]);
            pick_seq = pick_seq | ({JSEQ_W{queue_grant[q]}} & seq_all[q*JSEQ_W+:JSEQ_W]);
            pick_start = pick_start | ({OFS_W{queue_grant[q]}} & pend_start[q*OFS_W+:OFS_W]);
        end
    end

    // Array fields by job slot
    wire [ARR_W-1:0] arr;

    emp_ram_1r1w #(
        .WIDTH (ARR_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_arrays (
        .clk  (clk),
        .re   (queue_any),
        .raddr({pick_queue, pick_seq}),
        .rdata(arr),
        .we   (job_we),
        .waddr(job_waddr),
        .wdata(job_wdata)
    );

    // Stage 1: array fields arrive
    reg                 s1_valid;
    reg  [QUEUE_W-1:0]  s1_queue;
    reg  [1:0]          s1_kind;
    reg  [JSEQ_W-1:0]   s1_seq;
    reg  [OFS_W-1:0]    s1_start;

    // Stage 2: operands
    reg                 s2_valid;
    reg  [QUEUE_W-1:0]  s2_queue;
    reg  [1:0]          s2_kind;
    reg  [JSEQ_W-1:0]   s2_seq;
    reg  [ADDR_W-1:0]   s2_addr;
    reg  [OFS_W-1:0]    s2_first;
    reg  [OFS_W-1:0]    s2_count;
    reg                 s2_wide;
    reg  [COUNT_W-1:0]  s2_bags;
    reg  [COUNT_W-1:0]  s2_indices;
    reg  [MODE_W-1:0]   s2_mode;
    reg                 s2_bad;

    // Stage 3: first byte and last byte
    reg                 s3_valid;
    reg  [QUEUE_W-1:0]  s3_queue;
    reg  [1:0]          s3_kind;
    reg  [JSEQ_W-1:0]   s3_seq;
    reg  [LADDR_W-1:0]  s3_line;
    reg  [LINES_W-1:0]  s3_last_line;
    reg  [ENTRY_W-1:0]  s3_first;
    reg  [ENTRY_W-1:0]  s3_last;
    reg                 s3_wide;
    reg  [COUNT_W-1:0]  s3_bags;
    reg  [COUNT_W-1:0]  s3_indices;
    reg  [MODE_W-1:0]   s3_mode;
    reg                 s3_bad;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid <= 1'b0;
            s2_valid <= 1'b0;
            s3_valid <= 1'b0;
        end else begin
            s1_valid <= queue_any;
            s2_valid <= s1_valid;
            s3_valid <= s2_valid;
        end
    end

    wire [ADDR_W-1:0]  arr_oaddr = arr[ARR_OADDR_LSB+:ADDR_W];
    wire [ADDR_W-1:0]  arr_iaddr = arr[ARR_IADDR_LSB+:ADDR_W];
    wire [ADDR_W-1:0]  arr_waddr = arr[ARR_WADDR_LSB+:ADDR_W];
    wire [COUNT_W-1:0] arr_bags = arr[ARR_BAGS_LSB+:COUNT_W];
    wire [COUNT_W-1:0] arr_indices = arr[ARR_NIDX_LSB+:COUNT_W];

    always @(posedge clk) begin
        s1_queue <= pick_queue;
        s1_kind <= pick_kind;
        s1_seq <= pick_seq;
        s1_start <= pick_start;

        s2_queue <= s1_queue;
        s2_kind <= s1_kind;
        s2_seq <= s1_seq;
        s2_bags <= arr_bags;
        s2_indices <= arr_indices;
        s2_mode <= arr[ARR_MODE_LSB+:MODE_W];
        s2_bad <= arr[ARR_BAD_BIT];
        case (s1_kind)
            S_OFF: begin
                s2_addr <= arr_oaddr;
                s2_first <= {OFS_W{1'b0}};
                s2_count <= {1'b0, arr_bags} + 1'b1;
                s2_wide <= arr[ARR_OFF64_BIT];
            end
            S_IDX: begin
                s2_addr <= arr_iaddr;
                s2_first <= s1_start;
                s2_count <= {1'b0, arr_indices};
                s2_wide <= arr[ARR_IDX64_BIT];
            end
            default: begin
                s2_addr <= arr_waddr;
                s2_first <= s1_start;
                s2_count <= {1'b0, arr_indices};
                s2_wide <= 1'b0;
            end
        endcase
    end

    wire [SPAN_W-1:0] s2_first_bytes = s2_wide ? {s2_first, 3'b000} : {1'b0, s2_first, 2'b00};
    wire [SPAN_W-1:0] s2_count_bytes = s2_wide ? {s2_count, 3'b000} : {1'b0, s2_count, 2'b00};
    wire [ADDR_W-1:0] s2_start = s2_addr + {{(ADDR_W - SPAN_W) {1'b0}}, s2_first_bytes};
    wire [ADDR_W-1:0] s2_end = s2_addr + {{(ADDR_W - SPAN_W) {1'b0}}, s2_count_bytes} -
                               {{(ADDR_W - 1) {1'b0}}, 1'b1};

    always @(posedge clk) begin
        s3_queue <= s2_queue;
        s3_kind <= s2_kind;
        s3_seq <= s2_seq;
        s3_line <= s2_start[ADDR_W-1:LINE_OFS_W];
        s3_last_line <= s2_end[LINE_OFS_W+:LINES_W];
        s3_first <= s2_wide ? {1'b0, s2_start[LINE_OFS_W-1:3]} : s2_start[LINE_OFS_W-1:2];
        s3_last <= s2_wide ? {1'b0, s2_end[LINE_OFS_W-1:3]} : s2_end[LINE_OFS_W-1:2];
        s3_wide <= s2_wide;
        s3_bags <= s2_bags;
        s3_indices <= s2_indices;
        s3_mode <= s2_mode;
        s3_bad <= s2_bad;
    end

    // Results of a job that is being drained are dropped. The line count is
    // below 2^22, so the low bits of both line numbers are enough.
    wire s3_drop = drain[s3_queue] && (walk_seq[s3_queue*JSEQ_W+:JSEQ_W] == s3_seq);

    assign wr_valid = s3_valid && (s3_kind != KIND_LOAD) && !s3_drop;
    assign wr_queue = s3_queue;
    assign wr_stream = s3_kind;
    assign wr_seq = s3_seq;
    assign wr_line = s3_line;
    assign wr_lines = s3_last_line - s3_line[LINES_W-1:0] + 1'b1;
    assign wr_first = s3_first;
    assign wr_last = s3_last;
    assign wr_wide = s3_wide;
    assign wr_wsum = (s3_mode == MODE_WSUM);

    assign job_valid = s3_valid && (s3_kind == KIND_LOAD);
    assign job_queue = s3_queue;
    assign job_seq = s3_seq;
    assign job_num_bags = s3_bags;
    assign job_num_indices = s3_indices;
    assign job_mode = s3_mode;
    assign job_bad = s3_bad;

    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_busy
            assign busy[g] = (s1_valid && (s1_queue == g)) || (s2_valid && (s2_queue == g)) ||
                             (s3_valid && (s3_queue == g));
        end
    endgenerate

endmodule
