// Short shift FIFO with flush. Entry 0 is always the head, so the head is a
// register and can drive a port directly.
module emp_idx_buf #(
    parameter WIDTH = 8,
    parameter DEPTH = 2,
    parameter CNT_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire [CNT_W-1:0] count
);

    reg  [DEPTH*WIDTH-1:0] store;
    reg  [DEPTH*WIDTH-1:0] store_next;
    reg  [CNT_W-1:0]       used;

    wire                   pop_ok = pop && (used != {CNT_W{1'b0}});
    wire [CNT_W-1:0]       slot = pop_ok ? used - 1'b1 : used;

    assign head_valid = (used != {CNT_W{1'b0}});
    assign head_data  = store[WIDTH-1:0];
    assign count      = used;

    // Fill level
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            used <= {CNT_W{1'b0}};
        end else if (flush) begin
            used <= {CNT_W{1'b0}};
        end else begin
            used <= push ? slot + 1'b1 : slot;
        end
    end

    // Shift on pop, write behind the last kept entry
    integer i;
    always @(*) begin
        store_next = pop_ok ? (store >> WIDTH) : store;
        for (i = 0; i < DEPTH; i = i + 1) begin
            if (push && (slot == i[CNT_W-1:0])) begin
                store_next[i*WIDTH+:WIDTH] = push_data;
            end
        end
    end

    // Storage is not reset
    always @(posedge clk) begin
        if (push || pop_ok) begin
            store <= store_next;
        end
    end

endmodule
