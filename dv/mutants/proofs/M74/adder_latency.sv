// emp_fp32_add from an unknown state, with known operands in the first cycle only
module adder_latency (
    input wire        clk,
    input wire [31:0] a_first,
    input wire [31:0] b_first
);

    reg [2:0] step = 3'd0;

    always @(posedge clk) begin
        if (step != 3'd4) begin
            step <= step + 3'd1;
        end
    end

    wire [31:0] a = (step == 3'd0) ? a_first : 32'bx;
    wire [31:0] b = (step == 3'd0) ? b_first : 32'bx;
    wire [31:0] sum;
    wire        out_valid_unused;

    emp_fp32_add u_add (
        .clk      (clk),
        .rst_n    (1'bx),
        .in_valid (1'bx),
        .a        (a),
        .b        (b),
        .out_valid(out_valid_unused),
        .sum      (sum)
    );

    // Known four cycles later
    always @* begin
        if (step == 3'd4) begin
            assert ((|(sum & ~sum)) === 1'b0);
        end
    end

endmodule
