// Show-ahead FIFO of emp_upd on a one-read, one-write RAM. The owner keeps
// its own count of reserved entries and never pushes into a full FIFO.
module emp_upd_fifo #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7,
    parameter CNT_W  = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [CNT_W-1:0] count
);

    localparam BUF_CNT_W = 2;

    reg  [ADDR_W-1:0]    wr_ptr;
    reg  [ADDR_W-1:0]    rd_ptr;
    reg  [CNT_W-1:0]     ram_used;
    reg                  read_pending;
    reg  [BUF_CNT_W-1:0] buf_used;
    reg  [WIDTH-1:0]     buf_head;
    reg  [WIDTH-1:0]     buf_next;
    wire [WIDTH-1:0]     ram_rdata;

    wire pop = out_valid && out_ready;

    // Entries left in the output buffer after this cycle's pop
    wire [BUF_CNT_W-1:0] buf_kept = buf_used - {{(BUF_CNT_W - 1) {1'b0}}, pop};

    // A read is issued only when the two buffer entries can take its data
    // next to the read already in flight
    wire                 ram_read = (ram_used != {CNT_W{1'b0}}) &&
                                    ({1'b0, buf_kept} + {{BUF_CNT_W{1'b0}}, read_pending} < 3'd2);

    assign out_valid = (buf_used != {BUF_CNT_W{1'b0}});
    assign out_data  = buf_head;
    assign count     = ram_used + {{(CNT_W - 1) {1'b0}}, read_pending} + {{(CNT_W - BUF_CNT_W) {1'b0}}, buf_used};

    // Storage
    emp_ram_1r1w #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_ram (
        .clk  (clk),
        .re   (ram_read),
        .raddr(rd_ptr),
        .rdata(ram_rdata),
        .we   (in_valid),
        .waddr(wr_ptr),
        .wdata(in_data)
    );

    // Pointers and counts
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_ptr       <= {ADDR_W{1'b0}};
            rd_ptr       <= {ADDR_W{1'b0}};
            ram_used     <= {CNT_W{1'b0}};
            read_pending <= 1'b0;
            buf_used     <= {BUF_CNT_W{1'b0}};
        end else begin
            if (in_valid) begin
                wr_ptr <= wr_ptr + 1'b1;
            end
            if (ram_read) begin
                rd_ptr <= rd_ptr + 1'b1;
            end
            ram_used     <= ram_used + {{(CNT_W - 1) {1'b0}}, in_valid} - {{(CNT_W - 1) {1'b0}}, ram_read};
            read_pending <= ram_read;
            buf_used     <= buf_kept + {{(BUF_CNT_W - 1) {1'b0}}, read_pending};
        end
    end

    // Output buffer
    always @(posedge clk) begin
        if (pop) begin
            buf_head <= buf_next;
        end
        if (read_pending) begin
            if (buf_kept == {BUF_CNT_W{1'b0}}) begin
                buf_head <= ram_rdata;
            end else begin
                buf_next <= ram_rdata;
            end
        end
    end

endmodule
