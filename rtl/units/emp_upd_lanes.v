// Sixteen update lanes, x' = RN(x - RN(step * g)) for one line per cycle.
module emp_upd_lanes (
    clk,
    rst_n,
    in_valid,
    in_step,
    in_grad,
    in_row,
    out_valid,
    out_row
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    input wire in_valid;
    input wire [FP_W-1:0] in_step;
    input wire [LINE_BITS-1:0] in_grad;
    input wire [LINE_BITS-1:0] in_row;

    output wire out_valid;
    output wire [LINE_BITS-1:0] out_row;

    localparam MUL_LAT = 3;
    localparam ADD_LAT = 4;
    localparam LATENCY = MUL_LAT + ADD_LAT;

    reg [LATENCY-1:0] valid_pipe;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_pipe <= {LATENCY{1'b0}};
        end else begin
            valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
        end
    end

    assign out_valid = valid_pipe[LATENCY-1];

    // Row elements wait for the products
    reg [LINE_BITS-1:0] row_line[0:MUL_LAT-1];

    always @(posedge clk) begin : row_delay
        integer k;
        row_line[0] <= in_row;
        for (k = 1; k < MUL_LAT; k = k + 1) row_line[k] <= row_line[k-1];
    end

    genvar lane;
    generate
        for (lane = 0; lane < UPD_LANES; lane = lane + 1) begin : g_lane
            // Core valid outputs repeat valid_pipe
            /* verilator lint_off UNUSEDSIGNAL */
            wire prod_valid;
            wire diff_valid;
            /* verilator lint_on UNUSEDSIGNAL */

            wire [FP_W-1:0] prod;

            emp_fp32_mul u_mul (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (in_valid),
                .a        (in_step),
                .b        (in_grad[lane*FP_W+:FP_W]),
                .out_valid(prod_valid),
                .prod     (prod)
            );

            // Subtract by flipping the sign, exact for zeros and NaNs alike
            emp_fp32_add u_sub (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (valid_pipe[MUL_LAT-1]),
                .a        (row_line[MUL_LAT-1][lane*FP_W+:FP_W]),
                .b        ({~prod[FP_W-1], prod[FP_W-2:0]}),
                .out_valid(diff_valid),
                .sum      (out_row[lane*FP_W+:FP_W])
            );
        end
    endgenerate

endmodule
