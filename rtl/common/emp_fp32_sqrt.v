// Correctly rounded binary32 square root, one input per cycle, 27 cycles.
// Stage 1 normalizes a subnormal operand and doubles the significand when the
// exponent is odd, so the radicand lies in [1, 4). A restoring recurrence then
// takes one root bit per stage for 25 stages, and the last stage rounds on the
// 25th bit and on whether any remainder is left.
module emp_fp32_sqrt (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] a,
    output wire        out_valid,
    output wire [31:0] root
);

    `include "emp_defs.vh"

    localparam LATENCY = 27;
    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam SHIFT_W = 5;
    localparam RAD_W = MANT_W + 2;
    localparam ROOT_W = MANT_W + 1;
    localparam REM_W = ROOT_W + 3;
    localparam SEXP_W = 10;
    localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
    localparam [SEXP_W-1:0] EXP_BIAS = 10'd127;

    // Result classes
    localparam CLASS_W = 2;
    localparam [CLASS_W-1:0] CLASS_NUM = 2'd0;
    localparam [CLASS_W-1:0] CLASS_ZERO = 2'd1;
    localparam [CLASS_W-1:0] CLASS_INF = 2'd2;
    localparam [CLASS_W-1:0] CLASS_NAN = 2'd3;

    // Valid chain
    reg [LATENCY-1:0] valid_pipe;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_pipe <= {LATENCY{1'b0}};
        end else begin
            valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
        end
    end

    assign out_valid = valid_pipe[LATENCY-1];

    // Unpack
    wire             a_sign = a[FP_W-1];
    wire [EXP_W-1:0] a_exp = a[FP_W-2:FRAC_W];
    wire             frac_zero = (a[FRAC_W-1:0] == {FRAC_W{1'b0}});
    wire             a_nan = (a_exp == EXP_MAX) && !frac_zero;
    wire             a_inf = (a_exp == EXP_MAX) && frac_zero;
    wire             a_zero = (a_exp == {EXP_W{1'b0}}) && frac_zero;

    wire [CLASS_W-1:0] a_class = (a_nan || (a_sign && !a_zero)) ? CLASS_NAN :
                                 a_zero ? CLASS_ZERO : a_inf ? CLASS_INF : CLASS_NUM;

    // Normalize a subnormal significand
    wire [MANT_W-1:0] a_mant = {a_exp != {EXP_W{1'b0}}, a[FRAC_W-1:0]};

    reg [SHIFT_W-1:0] lead_zeros;
    integer i;
    always @(*) begin
        lead_zeros = {SHIFT_W{1'b0}};
        for (i = 0; i < MANT_W; i = i + 1) begin
            if (a_mant[i]) begin
                lead_zeros = MANT_W[SHIFT_W-1:0] - 1'b1 - i[SHIFT_W-1:0];
            end
        end
    end

    wire [MANT_W-1:0] norm_mant = a_mant << lead_zeros;
    wire [SEXP_W-1:0] exp_eff = (a_exp == {EXP_W{1'b0}}) ?
                                {{(SEXP_W-1){1'b0}}, 1'b1} - {{(SEXP_W-SHIFT_W){1'b0}}, lead_zeros} :
                                {{(SEXP_W-EXP_W){1'b0}}, a_exp};

    // Exponent plus bias lies in 105 to 381, so its top bit is always clear.
    // An odd sum means an odd true exponent, so the significand is doubled
    // and the result exponent is the floor of the half.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [SEXP_W-1:0] exp_sum = exp_eff + EXP_BIAS;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [EXP_W-1:0]  exp_half = exp_sum[EXP_W:1];
    wire [RAD_W-1:0]  radicand = exp_sum[0] ? {norm_mant, 2'b00} : {1'b0, norm_mant, 1'b0};

    reg [RAD_W-1:0]   rad_s1;
    reg [EXP_W-1:0]   exp_s1;
    reg [CLASS_W-1:0] class_s1;
    reg               sign_s1;

    always @(posedge clk) begin
        rad_s1   <= radicand;
        exp_s1   <= exp_half;
        class_s1 <= a_class;
        sign_s1  <= a_sign;
    end

    // One root bit per stage
    reg [RAD_W-1:0]   rad_q   [0:ROOT_W];
    reg [REM_W-1:0]   rem_q   [0:ROOT_W];
    reg [ROOT_W-1:0]  root_q  [0:ROOT_W];
    reg [EXP_W-1:0]   exp_q   [0:ROOT_W];
    reg [CLASS_W-1:0] class_q [0:ROOT_W];
    reg               sign_q  [0:ROOT_W];

    always @(*) begin
        rad_q[0]   = rad_s1;
        rem_q[0]   = {REM_W{1'b0}};
        root_q[0]  = {ROOT_W{1'b0}};
        exp_q[0]   = exp_s1;
        class_q[0] = class_s1;
        sign_q[0]  = sign_s1;
    end

    genvar stage;
    generate
        for (stage = 0; stage < ROOT_W; stage = stage + 1) begin : g_root
            // Radicand bits past the significand are zero
            localparam PAIR_LSB = RAD_W - 2 - 2 * stage;

            wire [1:0]       pair;
            wire [REM_W-1:0] rem_next = {rem_q[stage][REM_W-3:0], pair};
            wire [REM_W-1:0] trial = {1'b0, root_q[stage], 2'b01};
            wire             fits = (rem_next >= trial);

            if (PAIR_LSB >= 0) begin : g_pair
                assign pair = rad_q[stage][PAIR_LSB+1:PAIR_LSB];
            end else begin : g_zero_pair
                assign pair = 2'b00;
            end

            always @(posedge clk) begin
                rad_q[stage+1]   <= rad_q[stage];
                rem_q[stage+1]   <= fits ? rem_next - trial : rem_next;
                root_q[stage+1]  <= {root_q[stage][ROOT_W-2:0], fits};
                exp_q[stage+1]   <= exp_q[stage];
                class_q[stage+1] <= class_q[stage];
                sign_q[stage+1]  <= sign_q[stage];
            end
        end
    endgenerate

    // Round and pack
    wire [ROOT_W-2:0]  root_frac = root_q[ROOT_W][ROOT_W-2:0];
    wire               sticky = (rem_q[ROOT_W] != {REM_W{1'b0}});
    wire               round_up = root_frac[0] && (sticky || root_frac[1]);
    wire [FP_W-1:0]    rounded = {1'b0, exp_q[ROOT_W], root_frac[ROOT_W-2:1]} + {{(FP_W - 1) {1'b0}}, round_up};
    wire [CLASS_W-1:0] result_class = class_q[ROOT_W];

    reg [FP_W-1:0] root_r;

    always @(posedge clk) begin
        case (result_class)
            CLASS_NAN:  root_r <= FP32_QNAN;
            CLASS_ZERO: root_r <= {sign_q[ROOT_W], {(FP_W - 1) {1'b0}}};
            CLASS_INF:  root_r <= {1'b0, EXP_MAX, {FRAC_W{1'b0}}};
            default:    root_r <= rounded;
        endcase
    end

    assign root = root_r;

endmodule
