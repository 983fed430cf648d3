// Error log of the register block: a 16-entry FIFO with a saturating drop count.
module emp_regs_log (
    clk,
    rst_n,
    push_valid,
    push_entry,
    pop,
    clear,
    head_valid,
    head_entry,
    count,
    overflow
);

`include "emp_defs.vh"
`include "emp_regmap.vh"

    localparam ENTRY_W    = CODE_W + QUEUE_W + COOKIE_W + DETAIL_W;
    localparam LOG_COUNT_W   = $clog2(LOG_DEPTH + 1);
    localparam OVERFLOW_W = 16;
    localparam [OVERFLOW_W-1:0] OVERFLOW_MAX = {OVERFLOW_W{1'b1}};

    input  wire                  clk;
    input  wire                  rst_n;
    input  wire                  push_valid;
    input  wire [ENTRY_W-1:0]    push_entry;
    input  wire                  pop;
    input  wire                  clear;
    output wire                  head_valid;
    output wire [ENTRY_W-1:0]    head_entry;
    output wire [LOG_COUNT_W-1:0]   count;
    output reg  [OVERFLOW_W-1:0] overflow;

    wire push_ready;
    wire dropped = push_valid && !push_ready;

    // A pop in the cycle a new entry arrives makes room for it, so a full log
    // with both takes the entry and drops nothing.
    emp_fifo #(
        .WIDTH (ENTRY_W),
        .DEPTH (LOG_DEPTH),
        .CNT_W (LOG_COUNT_W)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (push_valid),
        .in_ready  (push_ready),
        .in_data   (push_entry),
        .out_valid (head_valid),
        .out_ready (pop),
        .out_data  (head_entry),
        .count     (count)
    );

    // Drop count, a drop wins over a same-cycle clear
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            overflow <= {OVERFLOW_W{1'b0}};
        end else if (clear) begin
            overflow <= dropped ? {{(OVERFLOW_W-1){1'b0}}, 1'b1} : {OVERFLOW_W{1'b0}};
        end else if (dropped && (overflow != OVERFLOW_MAX)) begin
            overflow <= overflow + 1'b1;
        end
    end

endmodule
