// Correctly rounded binary32 reciprocal, one input per cycle, 28 cycles.
// Stage 1 normalizes a subnormal operand and stage 2 takes the first quotient
// bit of 1 / 1.f, which is always one unless 1.f is exactly one. A restoring
// divider then takes one bit per stage, and the last two stages shift a
// subnormal result into place and round on the guard bit and the remainder.
module emp_fp32_rcp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] a,
    output wire        out_valid,
    output wire [31:0] recip
);

    `include "emp_defs.vh"

    localparam LATENCY = 28;
    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam SHIFT_W = 5;
    localparam REM_W = MANT_W + 1;
    localparam QBITS = MANT_W;
    localparam SEXP_W = 10;
    localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};

    // Biased exponent of 1 / (1.f * 2^(e - 127)) when 1.f is above one. For
    // 1.f of exactly one the quotient bits come out all ones with a nonzero
    // remainder, and the rounding carry lifts the exponent by one.
    localparam [SEXP_W-1:0] EXP_REFLECT = 10'd253;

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

    wire [CLASS_W-1:0] a_class = a_nan ? CLASS_NAN : a_zero ? CLASS_INF : a_inf ? CLASS_ZERO : CLASS_NUM;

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

    wire [SEXP_W-1:0] exp_eff = (a_exp == {EXP_W{1'b0}}) ?
                                {{(SEXP_W-1){1'b0}}, 1'b1} - {{(SEXP_W-SHIFT_W){1'b0}}, lead_zeros} :
                                {{(SEXP_W-EXP_W){1'b0}}, a_exp};

    reg [MANT_W-1:0]  divisor_s1;
    reg [SEXP_W-1:0]  exp_s1;
    reg [CLASS_W-1:0] class_s1;
    reg               sign_s1;

    always @(posedge clk) begin
        divisor_s1 <= a_mant << lead_zeros;
        exp_s1     <= EXP_REFLECT - exp_eff;
        class_s1   <= a_class;
        sign_s1    <= a_sign;
    end

    // First quotient bit
    reg [MANT_W-1:0]  divisor_s2;
    reg [REM_W-1:0]   rem_s2;
    reg [SEXP_W-1:0]  exp_s2;
    reg [CLASS_W-1:0] class_s2;
    reg               sign_s2;

    always @(posedge clk) begin
        divisor_s2 <= divisor_s1;
        rem_s2     <= {1'b1, {MANT_W{1'b0}}} - {1'b0, divisor_s1};
        exp_s2     <= exp_s1;
        class_s2   <= class_s1;
        sign_s2    <= sign_s1;
    end

    // One quotient bit per stage
    reg [MANT_W-1:0]  divisor_q [0:QBITS];
    reg [REM_W-1:0]   rem_q     [0:QBITS];
    reg [QBITS-1:0]   quot_q    [0:QBITS];
    reg [SEXP_W-1:0]  exp_q     [0:QBITS];
    reg [CLASS_W-1:0] class_q   [0:QBITS];
    reg               sign_q    [0:QBITS];

    always @(*) begin
        divisor_q[0] = divisor_s2;
        rem_q[0]     = rem_s2;
        quot_q[0]    = {QBITS{1'b0}};
        exp_q[0]     = exp_s2;
        class_q[0]   = class_s2;
        sign_q[0]    = sign_s2;
    end

    genvar stage;
    generate
        for (stage = 0; stage < QBITS; stage = stage + 1) begin : g_div
            wire [REM_W-1:0] rem_twice = {rem_q[stage][REM_W-2:0], 1'b0};
            wire             fits = (rem_twice >= {1'b0, divisor_q[stage]});

            always @(posedge clk) begin
                divisor_q[stage+1] <= divisor_q[stage];
                rem_q[stage+1]     <= fits ? rem_twice - {1'b0, divisor_q[stage]} : rem_twice;
                quot_q[stage+1]    <= {quot_q[stage][QBITS-2:0], fits};
                exp_q[stage+1]     <= exp_q[stage];
                class_q[stage+1]   <= class_q[stage];
                sign_q[stage+1]    <= sign_q[stage];
            end
        end
    endgenerate

    // Shift a subnormal result right, at most two places since the operand
    // exponent is at most 254
    wire [QBITS-1:0]  quot_bits = quot_q[QBITS];
    wire [MANT_W:0]   sig_full = {1'b1, quot_bits};
    wire              rem_left = (rem_q[QBITS] != {REM_W{1'b0}});
    wire [SEXP_W-1:0] exp_full = exp_q[QBITS];
    wire              exp_low = exp_full[SEXP_W-1] || (exp_full == {SEXP_W{1'b0}});
    wire              exp_over = !exp_full[SEXP_W-1] && (exp_full >= {{(SEXP_W-EXP_W){1'b0}}, EXP_MAX});
    wire              shift_two = exp_full[SEXP_W-1];

    reg [MANT_W-1:0]  sig_r;
    reg               sticky_r;
    reg [EXP_W-1:0]   exp_r;
    reg               over_r;
    reg [CLASS_W-1:0] class_r;
    reg               sign_r;

    always @(posedge clk) begin
        if (!exp_low) begin
            sig_r    <= sig_full[MANT_W-1:0];
            sticky_r <= rem_left;
            exp_r    <= exp_full[EXP_W-1:0];
        end else if (shift_two) begin
            sig_r    <= {1'b0, sig_full[MANT_W:2]};
            sticky_r <= rem_left || (sig_full[1:0] != 2'b00);
            exp_r    <= {EXP_W{1'b0}};
        end else begin
            sig_r    <= sig_full[MANT_W:1];
            sticky_r <= rem_left || sig_full[0];
            exp_r    <= {EXP_W{1'b0}};
        end
        over_r  <= exp_over;
        class_r <= class_q[QBITS];
        sign_r  <= sign_q[QBITS];
    end

    // Round and pack, the carry may reach the exponent or infinity
    wire            round_up = sig_r[0] && (sticky_r || sig_r[1]);
    wire [FP_W-2:0] rounded = {exp_r, sig_r[MANT_W-1:1]} + {{(FP_W - 2) {1'b0}}, round_up};

    reg [FP_W-1:0] recip_r;

    always @(posedge clk) begin
        case (class_r)
            CLASS_NAN:  recip_r <= FP32_QNAN;
            CLASS_ZERO: recip_r <= {sign_r, {(FP_W - 1) {1'b0}}};
            CLASS_INF:  recip_r <= {sign_r, EXP_MAX, {FRAC_W{1'b0}}};
            default:    recip_r <= over_r ? {sign_r, EXP_MAX, {FRAC_W{1'b0}}} : {sign_r, rounded};
        endcase
    end

    assign recip = recip_r;

endmodule
