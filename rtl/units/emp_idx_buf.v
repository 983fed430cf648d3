// FIFO that takes up to PUSH_MAX entries per cycle. The head entry sits in
// its own register so it can drive a port directly, and the entries behind
// it form a ring with decoded writes.
module emp_idx_buf #(
    parameter WIDTH    = 8,
    parameter DEPTH    = 2,
    parameter CNT_W    = 2,
    parameter PUSH_MAX = 1,
    parameter PUSH_W   = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [PUSH_W-1:0]         push_count,
    input  wire [PUSH_MAX*WIDTH-1:0] push_data,
    input  wire                      pop,
    output wire                      head_valid,
    output wire [WIDTH-1:0]          head_data,
    output wire [CNT_W-1:0]          count
);

    localparam RING = DEPTH - 1;

    reg  [WIDTH-1:0]      head;
    reg  [RING*WIDTH-1:0] ring;
    reg  [CNT_W-1:0]      used;
    reg  [CNT_W-1:0]      rd_ptr;
    reg  [CNT_W-1:0]      wr_ptr;

    wire pop_ok = pop && head_valid;
    wire ring_any = (used > {{(CNT_W - 1) {1'b0}}, 1'b1});
    wire head_free = !head_valid || pop_ok;

    // The head refills from the ring, or else from the first pushed entry
    wire from_ring = head_free && ring_any;
    wire from_push = head_free && !ring_any && (push_count != {PUSH_W{1'b0}});
    wire [PUSH_W-1:0] ring_count = from_push ? push_count - 1'b1 : push_count;

    assign head_valid = (used != {CNT_W{1'b0}});
    assign head_data  = head;
    assign count      = used;

    // Ring read
    reg [WIDTH-1:0] ring_head;
    integer i;
    always @(*) begin
        ring_head = {WIDTH{1'b0}};
        for (i = 0; i < RING; i = i + 1) begin
            ring_head = ring_head | ({WIDTH{rd_ptr == i[CNT_W-1:0]}} & ring[i*WIDTH+:WIDTH]);
        end
    end

    // Head and fill level
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            used <= {CNT_W{1'b0}};
            rd_ptr <= {CNT_W{1'b0}};
            wr_ptr <= {CNT_W{1'b0}};
        end else begin
            used <= used + {{(CNT_W - PUSH_W) {1'b0}}, push_count} - {{(CNT_W - 1) {1'b0}}, pop_ok};
            if (from_ring) begin
                rd_ptr <= (rd_ptr == RING - 1) ? {CNT_W{1'b0}} : rd_ptr + 1'b1;
            end
            wr_ptr <= (wr_ptr + ring_count >= RING) ? wr_ptr + ring_count - RING : wr_ptr + ring_count;
        end
    end

    // Storage is not reset
    always @(posedge clk) begin
        if (from_ring) begin
            head <= ring_head;
        end else if (from_push) begin
            head <= push_data[WIDTH-1:0];
        end
    end

    // Ring writes, one decode per entry. Lane j of the entries left for the
    // ring goes to wr_ptr + j.
    genvar g;
    generate
        for (g = 0; g < RING; g = g + 1) begin : g_entry
            localparam [CNT_W-1:0] ENTRY_ID = g;
            wire [CNT_W-1:0] offset = (ENTRY_ID >= wr_ptr) ? ENTRY_ID - wr_ptr : ENTRY_ID + RING - wr_ptr;
            wire [CNT_W-1:0] lane = offset + {{(CNT_W - 1) {1'b0}}, from_push};
            reg  [WIDTH-1:0] lane_data;
            integer j;

            always @(*) begin
                lane_data = {WIDTH{1'b0}};
                for (j = 0; j < PUSH_MAX; j = j + 1) begin
                    lane_data = lane_data | ({WIDTH{lane == j[CNT_W-1:0]}} & push_data[j*WIDTH+:WIDTH]);
                end
            end

            always @(posedge clk) begin
                if ({1'b0, offset} < {{(CNT_W + 1 - PUSH_W) {1'b0}}, ring_count}) begin
                    ring[g*WIDTH+:WIDTH] <= lane_data;
                end
            end
        end
    endgenerate

endmodule
