// Error log of the register block: a FIFO of entries with a saturating drop count.
module emp_regs_log #(
    parameter WIDTH      = 8,
    parameter DEPTH      = 16,
    parameter CNT_W      = 5,
    parameter OVERFLOW_W = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  push_valid,
    input  wire [WIDTH-1:0]      push_entry,
    input  wire                  pop,
    input  wire                  clear,
    output wire                  head_valid,
    output wire [WIDTH-1:0]      head_entry,
    output wire [CNT_W-1:0]      count,
    output reg  [OVERFLOW_W-1:0] overflow
);

    localparam [OVERFLOW_W-1:0] OVERFLOW_MAX = {OVERFLOW_W{1'b1}};

    wire push_ready;
    wire dropped = push_valid && !push_ready;

    // A pop in the cycle a new entry arrives makes room for it, so a full log
    // with both takes the entry and drops nothing.
    emp_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .CNT_W(CNT_W)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push_valid),
        .in_ready (push_ready),
        .in_data  (push_entry),
        .out_valid(head_valid),
        .out_ready(pop),
        .out_data (head_entry),
        .count    (count)
    );

    // Drop count, a drop wins over a same-cycle clear
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            overflow <= {OVERFLOW_W{1'b0}};
        end else if (clear) begin
            overflow <= dropped ? {{(OVERFLOW_W - 1) {1'b0}}, 1'b1} : {OVERFLOW_W{1'b0}};
        end else if (dropped && (overflow != OVERFLOW_MAX)) begin
            overflow <= overflow + 1'b1;
        end
    end

endmodule
