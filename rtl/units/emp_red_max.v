// FP32 maximum for pooling: -0 ranks below +0 and any NaN gives 0x7FC00000.
module emp_red_max (
    a,
    b,
    larger
);

    `include "emp_defs.vh"

    input wire [FP_W-1:0] a;
    input wire [FP_W-1:0] b;
    output wire [FP_W-1:0] larger;

    localparam EXP_W = 8;
    localparam FRAC_W = 23;

    wire a_nan = (a[FP_W-2:FRAC_W] == {EXP_W{1'b1}}) && (a[FRAC_W-1:0] != {FRAC_W{1'b0}});
    wire b_nan = (b[FP_W-2:FRAC_W] == {EXP_W{1'b1}}) && (b[FRAC_W-1:0] != {FRAC_W{1'b0}});

    // Sign-magnitude to an unsigned order key
    wire [FP_W-1:0] a_key = a[FP_W-1] ? ~a : {1'b1, a[FP_W-2:0]};
    wire [FP_W-1:0] b_key = b[FP_W-1] ? ~b : {1'b1, b[FP_W-2:0]};

    assign larger = (a_nan || b_nan) ? FP32_QNAN : ((a_key >= b_key) ? a : b);

endmodule
