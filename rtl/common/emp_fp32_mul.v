// Binary32 multiplier in three stages, round to nearest even, subnormals kept.
// Stage 1 unpacks and forms two 24 x 12 partial products, stage 2 adds them
// and counts leading zeros, and stage 3 shifts the product into place (left
// to normalize, right for a subnormal result), rounds and packs.
module emp_fp32_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire        out_valid,
    output wire [31:0] prod
);

    `include "emp_defs.vh"

    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam HALF_W = 12;
    localparam PART_W = MANT_W + HALF_W;
    localparam PROD_W = 2 * MANT_W;
    localparam SCALE_W = 11;
    localparam SHIFT_W = 6;
    localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
    localparam [FP_W-1:0] POS_INF = {1'b0, EXP_MAX, {FRAC_W{1'b0}}};
    // Biased exponent of the product is a_exp + b_exp - EXP_OFFSET - leading zeros
    localparam [SCALE_W-1:0] EXP_OFFSET = 11'd126;
    localparam [SCALE_W-1:0] RIGHT_MAX = PROD_W;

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
    wire [EXP_W-1:0]  a_exp = a[FP_W-2:FRAC_W];
    wire [EXP_W-1:0]  b_exp = b[FP_W-2:FRAC_W];
    wire              a_frac_zero = (a[FRAC_W-1:0] == {FRAC_W{1'b0}});
    wire              b_frac_zero = (b[FRAC_W-1:0] == {FRAC_W{1'b0}});
    wire              a_nan = (a_exp == EXP_MAX) && !a_frac_zero;
    wire              b_nan = (b_exp == EXP_MAX) && !b_frac_zero;
    wire              a_inf = (a_exp == EXP_MAX) && a_frac_zero;
    wire              b_inf = (b_exp == EXP_MAX) && b_frac_zero;
    wire              a_zero = (a_exp == {EXP_W{1'b0}}) && a_frac_zero;
    wire              b_zero = (b_exp == {EXP_W{1'b0}}) && b_frac_zero;
    wire [EXP_W-1:0]  a_exp_eff = (a_exp == {EXP_W{1'b0}}) ? {{(EXP_W-1){1'b0}}, 1'b1} : a_exp;
    wire [EXP_W-1:0]  b_exp_eff = (b_exp == {EXP_W{1'b0}}) ? {{(EXP_W-1){1'b0}}, 1'b1} : b_exp;
    wire [MANT_W-1:0] a_mant = {a_exp != {EXP_W{1'b0}}, a[FRAC_W-1:0]};
    wire [MANT_W-1:0] b_mant = {b_exp != {EXP_W{1'b0}}, b[FRAC_W-1:0]};

    reg               sign_s1;
    reg [SCALE_W-1:0] scale_s1;
    reg [PART_W-1:0]  part_lo_s1;
    reg [PART_W-1:0]  part_hi_s1;
    reg               nan_s1;
    reg               inf_s1;
    reg               zero_s1;

    always @(posedge clk) begin
        sign_s1    <= a[FP_W-1] ^ b[FP_W-1];
        scale_s1   <= {{(SCALE_W-EXP_W){1'b0}}, a_exp_eff} + {{(SCALE_W-EXP_W){1'b0}}, b_exp_eff};
        part_lo_s1 <= a_mant * {{(MANT_W-HALF_W){1'b0}}, b_mant[HALF_W-1:0]};
        part_hi_s1 <= a_mant * {{(MANT_W-HALF_W){1'b0}}, b_mant[MANT_W-1:HALF_W]};
        nan_s1     <= a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
        inf_s1     <= a_inf || b_inf;
        zero_s1    <= a_zero || b_zero;
    end

    // Full product
    wire [PROD_W-1:0] product = {{(PROD_W-PART_W){1'b0}}, part_lo_s1}
                              + {part_hi_s1, {HALF_W{1'b0}}};

    reg [SHIFT_W-1:0] lead_zeros;
    integer i;
    always @(*) begin
        lead_zeros = PROD_W[SHIFT_W-1:0];
        for (i = 0; i < PROD_W; i = i + 1) begin
            if (product[i]) begin
                lead_zeros = PROD_W[SHIFT_W-1:0] - 1'b1 - i[SHIFT_W-1:0];
            end
        end
    end

    reg               sign_s2;
    reg [SCALE_W-1:0] scale_s2;
    reg [PROD_W-1:0]  product_s2;
    reg [SHIFT_W-1:0] lead_zeros_s2;
    reg               nan_s2;
    reg               inf_s2;
    reg               zero_s2;

    always @(posedge clk) begin
        sign_s2       <= sign_s1;
        scale_s2      <= scale_s1;
        product_s2    <= product;
        lead_zeros_s2 <= lead_zeros;
        nan_s2        <= nan_s1;
        inf_s2        <= inf_s1;
        zero_s2       <= zero_s1;
    end

    // Target exponent before normalization, signed: scale - offset
    wire [SCALE_W-1:0] lead_wide = {{(SCALE_W-SHIFT_W){1'b0}}, lead_zeros_s2};
    wire [SCALE_W-1:0] exp_top = scale_s2 - EXP_OFFSET;
    wire               exp_top_neg = exp_top[SCALE_W-1];
    wire [SCALE_W-1:0] exp_norm = exp_top - lead_wide;
    wire               is_normal = !exp_top_neg && !exp_norm[SCALE_W-1] && (exp_norm != {SCALE_W{1'b0}});

    // Subnormal results shift by exp_top - 1, which may be negative
    wire [SCALE_W-1:0] sub_left = exp_top - 1'b1;
    wire [SCALE_W-1:0] sub_right_raw = {SCALE_W{1'b0}} - sub_left;
    wire [SCALE_W-1:0] sub_right = (sub_right_raw > RIGHT_MAX) ? RIGHT_MAX : sub_right_raw;
    wire               shift_right = !is_normal && sub_left[SCALE_W-1];
    wire [SHIFT_W-1:0] left_amount = is_normal ? lead_zeros_s2 : sub_left[SHIFT_W-1:0];

    wire [PROD_W-1:0]   norm_left = product_s2 << left_amount;
    wire [2*PROD_W-1:0] norm_right = {product_s2, {PROD_W{1'b0}}} >> sub_right;
    wire [PROD_W-1:0]   norm = shift_right ? {norm_right[2*PROD_W-1:PROD_W+1], norm_right[PROD_W] | (|norm_right[PROD_W-1:0])}
                                           : norm_left;
    wire [SCALE_W-1:0]  exp_field = is_normal ? exp_norm : {SCALE_W{1'b0}};

    // Round to nearest even, the carry may reach the exponent or infinity
    wire               round_bit = norm[PROD_W-MANT_W-1];
    wire               sticky = |norm[PROD_W-MANT_W-2:0];
    wire               round_up = round_bit && (sticky || norm[PROD_W-MANT_W]);
    wire [FP_W:0]      rounded = {exp_field[EXP_W:0], norm[PROD_W-2:PROD_W-MANT_W]}
                               + {{FP_W{1'b0}}, round_up};
    wire               overflow = (exp_field > {{(SCALE_W-EXP_W){1'b0}}, EXP_MAX})
                               || (rounded >= {1'b0, POS_INF});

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
