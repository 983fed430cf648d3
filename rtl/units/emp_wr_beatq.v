// Beat queue of the writer: a RAM FIFO with a three-entry prefetch in flops.
// We read the RAM only while the prefetch has room for the read in flight, so
// the output runs at one beat per cycle without a path from out_ready to the
// RAM read enable.
module emp_wr_beatq #(
    parameter WIDTH = 64,
    parameter DEPTH = 32,
    parameter PTR_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_push,
    output wire             in_space,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

    localparam CNT_W = PTR_W + 1;
    localparam PREFETCH = 3;
    localparam PREFETCH_W = 2;

    reg  [PTR_W-1:0]        write_ptr;
    reg  [PTR_W-1:0]        read_ptr;
    reg  [CNT_W-1:0]        ram_used;
    reg                     read_pending;

    wire [WIDTH-1:0]        ram_rdata;
    wire [PREFETCH_W-1:0]   prefetch_used;
    wire                    unused_prefetch_ready;

    wire                    ram_read = (ram_used != {CNT_W{1'b0}}) &&
                                       ({1'b0, prefetch_used} + {{PREFETCH_W{1'b0}}, read_pending} <
                                        PREFETCH[PREFETCH_W:0]);

    assign in_space = (ram_used != DEPTH[CNT_W-1:0]);

    emp_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(PTR_W)
    ) u_ram (
        .clk  (clk),
        .re   (ram_read),
        .raddr(read_ptr),
        .rdata(ram_rdata),
        .we   (in_push),
        .waddr(write_ptr),
        .wdata(in_data)
    );

    // Pointers and fill level
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            write_ptr    <= {PTR_W{1'b0}};
            read_ptr     <= {PTR_W{1'b0}};
            ram_used     <= {CNT_W{1'b0}};
            read_pending <= 1'b0;
        end else begin
            if (in_push) begin
                write_ptr <= write_ptr + 1'b1;
            end
            if (ram_read) begin
                read_ptr <= read_ptr + 1'b1;
            end
            if (in_push && !ram_read) begin
                ram_used <= ram_used + 1'b1;
            end else if (ram_read && !in_push) begin
                ram_used <= ram_used - 1'b1;
            end
            read_pending <= ram_read;
        end
    end

    // Prefetch, never full when a read lands
    emp_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(PREFETCH),
        .CNT_W(PREFETCH_W)
    ) u_prefetch (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (read_pending),
        .in_ready (unused_prefetch_ready),
        .in_data  (ram_rdata),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (prefetch_used)
    );

endmodule
