// Signed 8-bit integer times binary32 in three stages, round to nearest even,
// subnormals kept. Stage 1 forms the exact 31-bit product of |q| and the
// 24-bit significand, stage 2 finds the leading one and shifts the product
// right by up to seven places, and stage 3 rounds once and packs.
module emp_i8f32_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [7:0]  q,
    input  wire [31:0] b,
    output wire        out_valid,
    output wire [31:0] prod
);

    `include "emp_defs.vh"

    localparam INT_W = 8;
    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam PROD_W = 31;
    localparam TOP_W = PROD_W - MANT_W + 1;
    localparam OFFSET_W = 3;
    localparam SHIFT_W = 6;
    localparam ALIGN_W = PROD_W + TOP_W;
    localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
    localparam [FP_W-1:0] POS_INF = {1'b0, EXP_MAX, {FRAC_W{1'b0}}};

    // Valid chain
    reg valid_s1;
    reg valid_s2;
    reg valid_s3;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s1 <= 1'b0;
            valid_s2 <= 1'b0;
            valid_s3 <= 1'b0;
        end else begin
            valid_s1 <= in_valid;
            valid_s2 <= valid_s1;
            valid_s3 <= valid_s2;
        end
    end

    assign out_valid = valid_s3;

    // Unpack
    wire              q_neg = q[INT_W-1];
    wire [INT_W-1:0]  q_mag = q_neg ? (~q + 1'b1) : q;
    wire              q_zero = (q == {INT_W{1'b0}});
    wire [EXP_W-1:0]  b_exp = b[FP_W-2:FRAC_W];
    wire              b_frac_zero = (b[FRAC_W-1:0] == {FRAC_W{1'b0}});
    wire              b_nan = (b_exp == EXP_MAX) && !b_frac_zero;
    wire              b_inf = (b_exp == EXP_MAX) && b_frac_zero;
    wire              b_zero = (b_exp == {EXP_W{1'b0}}) && b_frac_zero;
    wire [EXP_W-1:0]  b_exp_eff = (b_exp == {EXP_W{1'b0}}) ? {{(EXP_W-1){1'b0}}, 1'b1} : b_exp;
    wire [MANT_W-1:0] b_mant = {b_exp != {EXP_W{1'b0}}, b[FRAC_W-1:0]};

    reg               sign_s1;
    reg [EXP_W-1:0]   exp_s1;
    reg [PROD_W-1:0]  product_s1;
    reg               nan_s1;
    reg               inf_s1;
    reg               zero_s1;

    always @(posedge clk) begin
        sign_s1    <= q_neg ^ b[FP_W-1];
        exp_s1     <= b_exp_eff;
        product_s1 <= {{(PROD_W-INT_W){1'b0}}, q_mag} * {{(PROD_W-MANT_W){1'b0}}, b_mant};
        nan_s1     <= b_nan || (b_inf && q_zero);
        inf_s1     <= b_inf;
        zero_s1    <= b_zero || q_zero;
    end

    // Leading one and alignment
    // |q| is 1 to 128, so the product of a normal b has its leading one in
    // bits 23 to 30 and we find it among those eight bits only. A product
    // whose leading one lies lower comes from a subnormal b, and then the
    // result is subnormal and exact, so it is taken as it is.
    wire [TOP_W-1:0]       product_top = product_s1[PROD_W-1:MANT_W-1];

    reg [OFFSET_W-1:0] lead_offset;
    integer i;
    always @(*) begin
        lead_offset = {OFFSET_W{1'b0}};
        for (i = 1; i < TOP_W; i = i + 1) begin
            if (product_top[i]) begin
                lead_offset = i[OFFSET_W-1:0];
            end
        end
    end

    wire [SHIFT_W-1:0]     align_shift = {{(SHIFT_W-OFFSET_W){1'b0}}, lead_offset};
    wire [ALIGN_W-1:0]     align_source = {product_s1, {TOP_W{1'b0}}};
    wire [MANT_W+TOP_W-1:0] aligned = align_source[align_shift+:MANT_W+TOP_W];
    wire                   implicit_one = aligned[MANT_W+TOP_W-1];
    wire [EXP_W:0]         exp_sum = {1'b0, exp_s1} + {{(EXP_W + 1 - OFFSET_W) {1'b0}}, lead_offset};

    reg               sign_s2;
    reg [EXP_W:0]     exp_field_s2;
    reg [FRAC_W-1:0]  frac_s2;
    reg               round_bit_s2;
    reg               sticky_s2;
    reg               nan_s2;
    reg               inf_s2;
    reg               zero_s2;

    always @(posedge clk) begin
        sign_s2      <= sign_s1;
        exp_field_s2 <= implicit_one ? exp_sum : {(EXP_W + 1) {1'b0}};
        frac_s2      <= aligned[TOP_W +: FRAC_W];
        round_bit_s2 <= aligned[TOP_W-1];
        sticky_s2    <= |aligned[TOP_W-2:0];
        nan_s2       <= nan_s1;
        inf_s2       <= inf_s1;
        zero_s2      <= zero_s1;
    end

    // Round to nearest even, the carry may reach the exponent or infinity
    wire              round_up = round_bit_s2 && (sticky_s2 || frac_s2[0]);
    wire [FP_W:0]     rounded = {exp_field_s2, frac_s2} + {{FP_W{1'b0}}, round_up};
    wire              overflow = (rounded >= {1'b0, POS_INF});

    reg [FP_W-1:0] prod_s3;

    always @(posedge clk) begin
        if (nan_s2) begin
            prod_s3 <= FP32_QNAN;
        end else if (inf_s2 || (!zero_s2 && overflow)) begin
            prod_s3 <= {sign_s2, POS_INF[FP_W-2:0]};
        end else if (zero_s2) begin
            prod_s3 <= {sign_s2, {(FP_W - 1) {1'b0}}};
        end else begin
            prod_s3 <= {sign_s2, rounded[FP_W-2:0]};
        end
    end

    assign prod = prod_s3;

endmodule
