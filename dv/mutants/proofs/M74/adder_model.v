// emp_fp32_add for the M74 proof. proof.ys shows that the real sum depends
// only on the operands four cycles earlier, so we keep only that: the sum is X
// when any operand bit was X then, and is otherwise a free value, the same in
// both copies.
module emp_fp32_add (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire        out_valid,
    output wire [31:0] sum
);

    // Valid chain as in the adder
    reg valid_s1;
    reg valid_s2;
    reg valid_s3;
    reg valid_s4;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s1 <= 1'b0;
            valid_s2 <= 1'b0;
            valid_s3 <= 1'b0;
            valid_s4 <= 1'b0;
        end else begin
            valid_s1 <= in_valid;
            valid_s2 <= valid_s1;
            valid_s3 <= valid_s2;
            valid_s4 <= valid_s3;
        end
    end

    assign out_valid = valid_s4;

    // The reduction XOR is X when any operand bit is
    reg unknown_s1;
    reg unknown_s2;
    reg unknown_s3;
    reg unknown_s4;

    always @(posedge clk) begin
        unknown_s1 <= ^{a, b};
        unknown_s2 <= unknown_s1;
        unknown_s3 <= unknown_s2;
        unknown_s4 <= unknown_s3;
    end

    wire [31:0] value;

    emp_fp32_value u_value (
        .a  (a),
        .b  (b),
        .sum(value)
    );

    assign sum = value ^ {32{unknown_s4}};

endmodule

(* blackbox *)
module emp_fp32_value (
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] sum
);
endmodule
