// Binary32 adder in four stages, round to nearest even, subnormals kept.
// Stage 1 unpacks and orders the operands by magnitude, stage 2 aligns the
// smaller one with guard, round and sticky bits, stage 3 adds and counts
// leading zeros, and stage 4 normalizes, rounds and packs.
module emp_fp32_add (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire        out_valid,
    output wire [31:0] sum
);

    `include "emp_defs.vh"

    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam EXT_W = MANT_W + 3;
    localparam SUM_W = EXT_W + 1;
    localparam SHIFT_W = 5;
    localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
    localparam [SHIFT_W-1:0] ALIGN_MAX = MANT_W + 2;
    localparam [FP_W-1:0] POS_INF = {1'b0, EXP_MAX, {FRAC_W{1'b0}}};

    // Valid chain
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

    // Unpack
    wire             a_sign = a[FP_W-1];
    wire             b_sign = b[FP_W-1];
    wire [EXP_W-1:0] a_exp = a[FP_W-2:FRAC_W];
    wire [EXP_W-1:0] b_exp = b[FP_W-2:FRAC_W];
    wire             a_nan = (a_exp == EXP_MAX) && (a[FRAC_W-1:0] != {FRAC_W{1'b0}});
    wire             b_nan = (b_exp == EXP_MAX) && (b[FRAC_W-1:0] != {FRAC_W{1'b0}});
    wire             a_inf = (a_exp == EXP_MAX) && (a[FRAC_W-1:0] == {FRAC_W{1'b0}});
    wire             b_inf = (b_exp == EXP_MAX) && (b[FRAC_W-1:0] == {FRAC_W{1'b0}});

    // Subnormals use exponent 1 with a clear hidden bit
    wire [EXP_W-1:0]  a_exp_eff = (a_exp == {EXP_W{1'b0}}) ? {{(EXP_W-1){1'b0}}, 1'b1} : a_exp;
    wire [EXP_W-1:0]  b_exp_eff = (b_exp == {EXP_W{1'b0}}) ? {{(EXP_W-1){1'b0}}, 1'b1} : b_exp;
    wire [MANT_W-1:0] a_mant = {a_exp != {EXP_W{1'b0}}, a[FRAC_W-1:0]};
    wire [MANT_W-1:0] b_mant = {b_exp != {EXP_W{1'b0}}, b[FRAC_W-1:0]};

    // Order by magnitude
    wire              swap = (b[FP_W-2:0] > a[FP_W-2:0]);
    wire [EXP_W-1:0]  big_exp = swap ? b_exp_eff : a_exp_eff;
    wire [EXP_W-1:0]  small_exp = swap ? a_exp_eff : b_exp_eff;
    wire [EXP_W-1:0]  exp_diff = big_exp - small_exp;

    reg               sign_s1;
    reg               eff_sub_s1;
    reg [EXP_W-1:0]   exp_s1;
    reg [MANT_W-1:0]  big_mant_s1;
    reg [MANT_W-1:0]  small_mant_s1;
    reg [SHIFT_W-1:0] align_s1;
    reg               nan_s1;
    reg               inf_s1;
    reg               inf_sign_s1;

    always @(posedge clk) begin
        sign_s1       <= swap ? b_sign : a_sign;
        eff_sub_s1    <= a_sign ^ b_sign;
        exp_s1        <= big_exp;
        big_mant_s1   <= swap ? b_mant : a_mant;
        small_mant_s1 <= swap ? a_mant : b_mant;
        align_s1      <= (exp_diff > {{(EXP_W-SHIFT_W){1'b0}}, ALIGN_MAX}) ? ALIGN_MAX : exp_diff[SHIFT_W-1:0];
        nan_s1        <= a_nan || b_nan || (a_inf && b_inf && (a_sign != b_sign));
        inf_s1        <= a_inf || b_inf;
        inf_sign_s1   <= a_inf ? a_sign : b_sign;
    end

    // Align the smaller operand
    wire [2*MANT_W+1:0] align_wide = {small_mant_s1, {(MANT_W+2){1'b0}}} >> align_s1;
    wire                align_sticky = |align_wide[MANT_W-1:0];

    reg               sign_s2;
    reg               eff_sub_s2;
    reg [EXP_W-1:0]   exp_s2;
    reg [EXT_W-1:0]   big_ext_s2;
    reg [EXT_W-1:0]   small_ext_s2;
    reg               nan_s2;
    reg               inf_s2;
    reg               inf_sign_s2;

    always @(posedge clk) begin
        sign_s2      <= sign_s1;
        eff_sub_s2   <= eff_sub_s1;
        exp_s2       <= exp_s1;
        big_ext_s2   <= {big_mant_s1, 3'b000};
        small_ext_s2 <= {align_wide[2*MANT_W+1:MANT_W], align_sticky};
        nan_s2       <= nan_s1;
        inf_s2       <= inf_s1;
        inf_sign_s2  <= inf_sign_s1;
    end

    // Add or subtract magnitudes
    wire [SUM_W-1:0] mag_sum = eff_sub_s2 ? ({1'b0, big_ext_s2} - {1'b0, small_ext_s2})
                                          : ({1'b0, big_ext_s2} + {1'b0, small_ext_s2});

    // Leading zeros below the carry bit
    reg [SHIFT_W-1:0] lead_zeros;
    integer i;
    always @(*) begin
        lead_zeros = EXT_W[SHIFT_W-1:0];
        for (i = 0; i < EXT_W; i = i + 1) begin
            if (mag_sum[i]) begin
                lead_zeros = EXT_W[SHIFT_W-1:0] - 1'b1 - i[SHIFT_W-1:0];
            end
        end
    end

    reg               sign_s3;
    reg [EXP_W-1:0]   exp_s3;
    reg [SUM_W-1:0]   mag_s3;
    reg [SHIFT_W-1:0] lead_zeros_s3;
    reg               nan_s3;
    reg               inf_s3;
    reg               inf_sign_s3;

    always @(posedge clk) begin
        // An exact zero is +0 unless both operands were -0
        sign_s3       <= (mag_sum == {SUM_W{1'b0}}) ? (sign_s2 && !eff_sub_s2) : sign_s2;
        exp_s3        <= exp_s2;
        mag_s3        <= mag_sum;
        lead_zeros_s3 <= lead_zeros;
        nan_s3        <= nan_s2;
        inf_s3        <= inf_s2;
        inf_sign_s3   <= inf_sign_s2;
    end

    // Normalize, never below exponent 1
    wire [EXP_W-1:0] exp_room = exp_s3 - 1'b1;
    wire [EXP_W-1:0] left_shift = ({{(EXP_W-SHIFT_W){1'b0}}, lead_zeros_s3} > exp_room) ?
                                  exp_room : {{(EXP_W-SHIFT_W){1'b0}}, lead_zeros_s3};
    wire             carry_out = mag_s3[SUM_W-1];
    wire [EXT_W-1:0] norm_left = mag_s3[EXT_W-1:0] << left_shift;
    wire [EXT_W-1:0] norm = carry_out ? {mag_s3[SUM_W-1:2], mag_s3[1] | mag_s3[0]} : norm_left;
    wire [EXP_W-1:0] norm_exp = carry_out ? exp_s3 + 1'b1 : exp_s3 - left_shift;
    wire [EXP_W-1:0] exp_field = norm[EXT_W-1] ? norm_exp : {EXP_W{1'b0}};

    // Round to nearest even, the carry may reach the exponent or infinity
    wire             round_bit = norm[2];
    wire             sticky = norm[1] | norm[0];
    wire             round_up = round_bit && (sticky || norm[3]);
    wire [FP_W-1:0]  rounded = {1'b0, exp_field, norm[EXT_W-2:3]} + {{(FP_W-1){1'b0}}, round_up};
    wire             overflow = (rounded >= POS_INF);

    reg [FP_W-1:0] sum_s4;

    always @(posedge clk) begin
        if (nan_s3) begin
            sum_s4 <= FP32_QNAN;
        end else if (inf_s3) begin
            sum_s4 <= {inf_sign_s3, POS_INF[FP_W-2:0]};
        end else if (overflow) begin
            sum_s4 <= {sign_s3, POS_INF[FP_W-2:0]};
        end else begin
            sum_s4 <= {sign_s3, rounded[FP_W-2:0]};
        end
    end

    assign sum = sum_s4;

endmodule
