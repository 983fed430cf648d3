// Correctly rounded binary32 reciprocal of a 24-bit integer, one per cycle.
// The length is normalized so its top bit is set, then a restoring divider
// produces one quotient bit per stage. The exact quotient of a power of two
// by a 24-bit divisor is never a rounding midpoint, so the last remainder
// alone decides the rounding. LATENCY must be 27 or 28.
module emp_fp32_recip #(
    parameter LATENCY = 28
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [23:0] len,
    output wire        out_valid,
    output wire [31:0] recip
);

    `include "emp_defs.vh"

    localparam EXP_W = 8;
    localparam FRAC_W = 23;
    localparam MANT_W = 24;
    localparam REM_W = MANT_W + 1;
    localparam SHIFT_W = 5;
    localparam QBITS = MANT_W - 1;
    localparam CORE_DEPTH = QBITS + 4;
    localparam PAD_DEPTH = LATENCY - CORE_DEPTH;
    localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
    // Exponent field of 1/len is EXP_BASE plus the leading zeros of len, plus
    // one more when len is a power of two
    localparam [EXP_W-1:0] EXP_BASE = 8'd103;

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

    // Normalize the divisor
    reg [SHIFT_W-1:0] lead_zeros;
    integer i;
    always @(*) begin
        lead_zeros = MANT_W[SHIFT_W-1:0];
        for (i = 0; i < MANT_W; i = i + 1) begin
            if (len[i]) begin
                lead_zeros = MANT_W[SHIFT_W-1:0] - 1'b1 - i[SHIFT_W-1:0];
            end
        end
    end

    reg [MANT_W-1:0] divisor_s1;
    reg [EXP_W-1:0]  exp_s1;
    reg              zero_s1;

    always @(posedge clk) begin
        divisor_s1 <= len << lead_zeros;
        exp_s1     <= EXP_BASE + {{(EXP_W-SHIFT_W){1'b0}}, lead_zeros};
        zero_s1    <= (len == {MANT_W{1'b0}});
    end

    // Leading quotient bit is always one
    reg [MANT_W-1:0] divisor_s2;
    reg [REM_W-1:0]  rem_s2;
    reg [EXP_W-1:0]  exp_s2;
    reg              pow2_s2;
    reg              zero_s2;

    always @(posedge clk) begin
        divisor_s2 <= divisor_s1;
        rem_s2     <= {1'b1, {MANT_W{1'b0}}} - {1'b0, divisor_s1};
        exp_s2     <= exp_s1;
        pow2_s2    <= (divisor_s1 == {1'b1, {(MANT_W-1){1'b0}}});
        zero_s2    <= zero_s1;
    end

    // One quotient bit per stage
    reg [MANT_W-1:0] divisor_q [0:QBITS];
    reg [REM_W-1:0]  rem_q     [0:QBITS];
    reg [QBITS-1:0]  quot_q    [0:QBITS];
    reg [EXP_W-1:0]  exp_q     [0:QBITS];
    reg              pow2_q    [0:QBITS];
    reg              zero_q    [0:QBITS];

    always @(*) begin
        divisor_q[0] = divisor_s2;
        rem_q[0]     = rem_s2;
        quot_q[0]    = {QBITS{1'b0}};
        exp_q[0]     = exp_s2;
        pow2_q[0]    = pow2_s2;
        zero_q[0]    = zero_s2;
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
                pow2_q[stage+1]    <= pow2_q[stage];
                zero_q[stage+1]    <= zero_q[stage];
            end
        end
    endgenerate

    // Round on the final remainder, ties cannot occur
    reg [QBITS-1:0] quot_r;
    reg [EXP_W-1:0] exp_r;
    reg             round_up_r;
    reg             pow2_r;
    reg             zero_r;

    always @(posedge clk) begin
        quot_r     <= quot_q[QBITS];
        exp_r      <= exp_q[QBITS];
        round_up_r <= ({rem_q[QBITS][REM_W-2:0], 1'b0} > {1'b0, divisor_q[QBITS]});
        pow2_r     <= pow2_q[QBITS];
        zero_r     <= zero_q[QBITS];
    end

    // Pack
    reg [FP_W-1:0] recip_p;

    always @(posedge clk) begin
        if (zero_r) begin
            recip_p <= {1'b0, EXP_MAX, {FRAC_W{1'b0}}};
        end else if (pow2_r) begin
            recip_p <= {1'b0, exp_r + 1'b1, {FRAC_W{1'b0}}};
        end else begin
            recip_p <= {1'b0, exp_r, quot_r} + {{(FP_W - 1) {1'b0}}, round_up_r};
        end
    end

    // Padding up to LATENCY
    generate
        if (PAD_DEPTH > 0) begin : g_pad
            reg [FP_W-1:0] pad_q [0:PAD_DEPTH-1];
            integer k;

            always @(posedge clk) begin
                pad_q[0] <= recip_p;
                for (k = 1; k < PAD_DEPTH; k = k + 1) begin
                    pad_q[k] <= pad_q[k-1];
                end
            end

            assign recip = pad_q[PAD_DEPTH-1];
        end else begin : g_nopad
            assign recip = recip_p;
        end
    endgenerate

endmodule
