// Short shift FIFO that takes up to PUSH_MAX entries per cycle. Entry 0 is
// always the head, so the head is a register and can drive a port directly.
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

    reg  [DEPTH*WIDTH-1:0]     store;
    reg  [(DEPTH+1)*WIDTH-1:0] merged;
    reg  [CNT_W-1:0]           used;

    wire             pop_ok = pop && (used != {CNT_W{1'b0}});
    wire             any_push = (push_count != {PUSH_W{1'b0}});
    wire [CNT_W-1:0] used_push = used + {{(CNT_W - PUSH_W) {1'b0}}, push_count};

    assign head_valid = (used != {CNT_W{1'b0}});
    assign head_data  = store[WIDTH-1:0];
    assign count      = used;

    // Fill level
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            used <= {CNT_W{1'b0}};
        end else if (pop_ok) begin
            used <= used_push - 1'b1;
        end else begin
            used <= used_push;
        end
    end

    // Pushes are merged behind the last entry as if nothing popped, with one
    // spare entry at the end. A pop then only selects the merged entries one
    // place down, which keeps the late pop off the write decode.
    integer i;
    integer j;
    always @(*) begin
        merged = {{WIDTH{1'b0}}, store};
        for (i = 0; i <= DEPTH; i = i + 1) begin
            for (j = 0; j < PUSH_MAX; j = j + 1) begin
                if ((j[PUSH_W-1:0] < push_count) && ({1'b0, used} + j[CNT_W:0] == i[CNT_W:0])) begin
                    merged[i*WIDTH+:WIDTH] = push_data[j*WIDTH+:WIDTH];
                end
            end
        end
    end

    // Storage is not reset
    always @(posedge clk) begin
        if (pop_ok) begin
            store <= merged[WIDTH+:DEPTH*WIDTH];
        end else if (any_push) begin
            store <= merged[DEPTH*WIDTH-1:0];
        end
    end

endmodule
