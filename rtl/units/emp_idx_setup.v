// Stream setup, shared by all queues. A walker asks for a stream once it
// knows where the stream starts (offsets at job open, indices and weights at
// offsets[0]); this unit turns the start element and the array length into
// the first line address, the line count and the entry inside the first line.
module emp_idx_setup (
    clk,
    rst_n,
    setup_req,
    setup_ack,
    run,
    idx64,
    off64,
    start_elem,
    num_bags,
    num_indices,
    index_addr,
    offset_addr,
    weight_addr,
    wr_valid,
    wr_queue,
    wr_stream,
    wr_line,
    wr_lines,
    wr_entry,
    busy
);

`include "emp_defs.vh"

    localparam STREAMS = 3;
    localparam STREAM_W = 2;
    localparam S_OFF = 0;
    localparam S_IDX = 1;
    localparam S_WGT = 2;
    localparam OFS_W = COUNT_W + 1;
    localparam LADDR_W = ADDR_W - LINE_OFS_W;
    localparam LINES_W = 23;
    localparam ENTRY_W = 4;
    localparam SPAN_W = OFS_W + 3;

    input  wire                           clk;
    input  wire                           rst_n;
    input  wire [NUM_QUEUES*STREAMS-1:0]  setup_req;
    output wire [NUM_QUEUES*STREAMS-1:0]  setup_ack;
    input  wire [NUM_QUEUES-1:0]          run;
    input  wire [NUM_QUEUES-1:0]          idx64;
    input  wire [NUM_QUEUES-1:0]          off64;
    input  wire [NUM_QUEUES*OFS_W-1:0]    start_elem;
    input  wire [NUM_QUEUES*COUNT_W-1:0]  num_bags;
    input  wire [NUM_QUEUES*COUNT_W-1:0]  num_indices;
    input  wire [NUM_QUEUES*ADDR_W-1:0]   index_addr;
    input  wire [NUM_QUEUES*ADDR_W-1:0]   offset_addr;
    input  wire [NUM_QUEUES*ADDR_W-1:0]   weight_addr;
    output wire                           wr_valid;
    output wire [QUEUE_W-1:0]             wr_queue;
    output wire [STREAM_W-1:0]            wr_stream;
    output wire [LADDR_W-1:0]             wr_line;
    output wire [LINES_W-1:0]             wr_lines;
    output wire [ENTRY_W-1:0]             wr_entry;
    output wire [NUM_QUEUES-1:0]          busy;

    // Pick a queue, then its oldest stream
    wire [NUM_QUEUES-1:0] queue_req;
    wire [NUM_QUEUES-1:0] queue_grant;
    wire                  queue_any;

    genvar g;
    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_req
            assign queue_req[g] = |setup_req[g*STREAMS+:STREAMS] && run[g];
            assign setup_ack[g*STREAMS+S_OFF] = queue_grant[g] && setup_req[g*STREAMS+S_OFF];
            assign setup_ack[g*STREAMS+S_IDX] = queue_grant[g] && !setup_req[g*STREAMS+S_OFF] &&
                                                setup_req[g*STREAMS+S_IDX];
            assign setup_ack[g*STREAMS+S_WGT] = queue_grant[g] && !setup_req[g*STREAMS+S_OFF] &&
                                                !setup_req[g*STREAMS+S_IDX] &&
                                                setup_req[g*STREAMS+S_WGT];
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

    // Operands of the granted request
    reg  [QUEUE_W-1:0]  pick_queue;
    reg  [STREAM_W-1:0] pick_stream;
    reg  [ADDR_W-1:0]   pick_addr;
    reg  [OFS_W-1:0]    pick_first;
    reg  [OFS_W-1:0]    pick_count;
    reg                 pick_wide;
    integer q;
    always @(*) begin
        pick_queue = {QUEUE_W{1'b0}};
        pick_stream = S_OFF[STREAM_W-1:0];
        pick_addr = {ADDR_W{1'b0}};
        pick_first = {OFS_W{1'b0}};
        pick_count = {OFS_W{1'b0}};
        pick_wide = 1'b0;
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            if (setup_ack[q*STREAMS+S_OFF]) begin
                pick_queue = q[QUEUE_W-1:0];
                pick_stream = S_OFF[STREAM_W-1:0];
                pick_addr = offset_addr[q*ADDR_W+:ADDR_W];
                pick_count = {1'b0, num_bags[q*COUNT_W+:COUNT_W]} + 1'b1;
                pick_wide = off64[q];
            end else if (setup_ack[q*STREAMS+S_IDX]) begin
                pick_queue = q[QUEUE_W-1:0];
                pick_stream = S_IDX[STREAM_W-1:0];
                pick_addr = index_addr[q*ADDR_W+:ADDR_W];
                pick_first = start_elem[q*OFS_W+:OFS_W];
                pick_count = {1'b0, num_indices[q*COUNT_W+:COUNT_W]};
                pick_wide = idx64[q];
            end else if (setup_ack[q*STREAMS+S_WGT]) begin
                pick_queue = q[QUEUE_W-1:0];
                pick_stream = S_WGT[STREAM_W-1:0];
                pick_addr = weight_addr[q*ADDR_W+:ADDR_W];
                pick_first = start_elem[q*OFS_W+:OFS_W];
                pick_count = {1'b0, num_indices[q*COUNT_W+:COUNT_W]};
            end
        end
    end

    // Stage 1: operands
    reg                 s1_valid;
    reg  [QUEUE_W-1:0]  s1_queue;
    reg  [STREAM_W-1:0] s1_stream;
    reg  [ADDR_W-1:0]   s1_addr;
    reg  [OFS_W-1:0]    s1_first;
    reg  [OFS_W-1:0]    s1_count;
    reg                 s1_wide;

    // Stage 2: first byte and last byte
    reg                 s2_valid;
    reg  [QUEUE_W-1:0]  s2_queue;
    reg  [STREAM_W-1:0] s2_stream;
    reg  [LADDR_W-1:0]  s2_line;
    reg  [LINES_W-1:0]  s2_last_line;
    reg  [ENTRY_W-1:0]  s2_entry;

    wire [SPAN_W-1:0] s1_first_bytes = s1_wide ? {s1_first, 3'b000} : {1'b0, s1_first, 2'b00};
    wire [SPAN_W-1:0] s1_count_bytes = s1_wide ? {s1_count, 3'b000} : {1'b0, s1_count, 2'b00};
    wire [ADDR_W-1:0] s1_start = s1_addr + {{(ADDR_W - SPAN_W) {1'b0}}, s1_first_bytes};
    wire [ADDR_W-1:0] s1_last = s1_addr + {{(ADDR_W - SPAN_W) {1'b0}}, s1_count_bytes} -
                                {{(ADDR_W - 1) {1'b0}}, 1'b1};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid <= 1'b0;
            s2_valid <= 1'b0;
        end else begin
            s1_valid <= queue_any;
            s2_valid <= s1_valid;
        end
    end

    always @(posedge clk) begin
        s1_queue <= pick_queue;
        s1_stream <= pick_stream;
        s1_addr <= pick_addr;
        s1_first <= pick_first;
        s1_count <= pick_count;
        s1_wide <= pick_wide;
        s2_queue <= s1_queue;
        s2_stream <= s1_stream;
        s2_line <= s1_start[ADDR_W-1:LINE_OFS_W];
        s2_last_line <= s1_last[LINE_OFS_W+:LINES_W];
        s2_entry <= s1_wide ? {1'b0, s1_start[LINE_OFS_W-1:3]} : s1_start[LINE_OFS_W-1:2];
    end

    // Stage 2 result, dropped if the job stopped meanwhile. The line count is
    // below 2^22, so the low bits of both line numbers are enough.

    assign wr_valid = s2_valid && run[s2_queue];
    assign wr_queue = s2_queue;
    assign wr_stream = s2_stream;
    assign wr_line = s2_line;
    assign wr_lines = s2_last_line - s2_line[LINES_W-1:0] + 1'b1;
    assign wr_entry = s2_entry;

    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_busy
            assign busy[g] = (s1_valid && (s1_queue == g)) || (s2_valid && (s2_queue == g));
        end
    endgenerate

endmodule
