// Flop FIFO of the row cache. The free entry at the tail is written in every
// cycle that the queue has room, whether or not a push comes, so the write
// enables come from flops and only the pointers wait for the push. Unlike
// emp_fifo, a full queue takes no push in a cycle that pops.
module emp_cache_queue #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter CNT_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [CNT_W-1:0] count
);

    localparam PTR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);

    reg [WIDTH-1:0] mem [0:DEPTH-1];
    reg [PTR_W-1:0] wr_ptr;
    reg [PTR_W-1:0] rd_ptr;
    reg [CNT_W-1:0] used;

    wire room = (used != DEPTH[CNT_W-1:0]);
    wire push = in_valid && room;
    wire pop  = out_valid && out_ready;

    assign in_ready  = room;
    assign out_valid = (used != {CNT_W{1'b0}});
    assign out_data  = mem[rd_ptr];
    assign count     = used;

    // Pointers and fill level
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_ptr <= {PTR_W{1'b0}};
            rd_ptr <= {PTR_W{1'b0}};
            used   <= {CNT_W{1'b0}};
        end else begin
            if (push) begin
                wr_ptr <= (wr_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
            end
            if (pop) begin
                rd_ptr <= (rd_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
            end
            if (push && !pop) begin
                used <= used + 1'b1;
            end else if (pop && !push) begin
                used <= used - 1'b1;
            end
        end
    end

    // Storage is not reset. The tail entry lies outside the fill level until
    // a push counts it.
    always @(posedge clk) begin
        if (room) begin
            mem[wr_ptr] <= in_data;
        end
    end

endmodule
