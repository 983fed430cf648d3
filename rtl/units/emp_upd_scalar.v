// Step of one row per cycle for the update lanes, fixed latency for both
// optimizers so rows leave in order. SGD takes RN(LR * s). Adagrad chains
// m = RN(RN(s * s) * G), v' = RN(v + m), r = RN(1 / RN(RN(sqrt(v')) + EPS))
// and RN(RN(LR * s) * r), and also returns v'.
module emp_upd_scalar (
    clk,
    rst_n,
    in_valid,
    in_scale,
    in_lr,
    in_eps,
    in_grad,
    in_state,
    in_adagrad,
    out_valid,
    out_step,
    out_state
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    input wire in_valid;
    input wire [FP_W-1:0] in_scale;
    input wire [FP_W-1:0] in_lr;
    input wire [FP_W-1:0] in_eps;
    input wire [FP_W-1:0] in_grad;
    input wire [FP_W-1:0] in_state;
    input wire in_adagrad;

    output wire out_valid;
    output wire [FP_W-1:0] out_step;
    output wire [FP_W-1:0] out_state;

    localparam MUL_LAT = 3;
    localparam ADD_LAT = 4;
    localparam SQRT_LAT = 27;
    localparam RCP_LAT = 28;

    // Issue cycle of each operation after the row enters
    localparam AT_MEAN = MUL_LAT;
    localparam AT_STATE = AT_MEAN + MUL_LAT;
    localparam AT_SQRT = AT_STATE + ADD_LAT;
    localparam AT_EPS = AT_SQRT + SQRT_LAT;
    localparam AT_RCP = AT_EPS + ADD_LAT;
    localparam AT_STEP = AT_RCP + RCP_LAT;
    localparam LATENCY = AT_STEP + MUL_LAT;

    // Delay line lengths
    localparam GRAD_DELAY = AT_MEAN;
    localparam STATE_DELAY = AT_STATE;
    localparam EPS_DELAY = AT_EPS;
    localparam LRS_DELAY = LATENCY - MUL_LAT;
    localparam LRS_TAP = AT_STEP - MUL_LAT;
    localparam NEW_STATE_DELAY = LATENCY - AT_SQRT;

    // Valid and optimizer chains
    reg [LATENCY-1:0] valid_pipe;
    reg [LATENCY-1:0] adagrad_pipe;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_pipe <= {LATENCY{1'b0}};
        end else begin
            valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
        end
    end

    always @(posedge clk) begin
        adagrad_pipe <= {adagrad_pipe[LATENCY-2:0], in_adagrad};
    end

    assign out_valid = valid_pipe[LATENCY-1];

    // Operand delay lines
    reg [FP_W-1:0] grad_line     [0:GRAD_DELAY-1];
    reg [FP_W-1:0] state_line    [0:STATE_DELAY-1];
    reg [FP_W-1:0] eps_line      [0:EPS_DELAY-1];
    reg [FP_W-1:0] lrs_line      [0:LRS_DELAY-1];
    reg [FP_W-1:0] new_state_line[0:NEW_STATE_DELAY-1];

    wire [FP_W-1:0] lr_scale;
    wire [FP_W-1:0] new_state;

    always @(posedge clk) begin : delay_lines
        integer k;
        grad_line[0]      <= in_grad;
        state_line[0]     <= in_state;
        eps_line[0]       <= in_eps;
        lrs_line[0]       <= lr_scale;
        new_state_line[0] <= new_state;
        for (k = 1; k < GRAD_DELAY; k = k + 1) grad_line[k] <= grad_line[k-1];
        for (k = 1; k < STATE_DELAY; k = k + 1) state_line[k] <= state_line[k-1];
        for (k = 1; k < EPS_DELAY; k = k + 1) eps_line[k] <= eps_line[k-1];
        for (k = 1; k < LRS_DELAY; k = k + 1) lrs_line[k] <= lrs_line[k-1];
        for (k = 1; k < NEW_STATE_DELAY; k = k + 1) new_state_line[k] <= new_state_line[k-1];
    end

    // Core valid outputs repeat valid_pipe
    /* verilator lint_off UNUSEDSIGNAL */
    wire sq_scale_valid;
    wire lr_scale_valid;
    wire mean_valid;
    wire new_state_valid;
    wire root_valid;
    wire denom_valid;
    wire recip_valid;
    wire step_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    // s * s and LR * s
    wire [FP_W-1:0] sq_scale;

    emp_fp32_mul u_sq_scale (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .a        (in_scale),
        .b        (in_scale),
        .out_valid(sq_scale_valid),
        .prod     (sq_scale)
    );

    emp_fp32_mul u_lr_scale (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .a        (in_lr),
        .b        (in_scale),
        .out_valid(lr_scale_valid),
        .prod     (lr_scale)
    );

    // m and v'
    wire [FP_W-1:0] mean;

    emp_fp32_mul u_mean (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_pipe[AT_MEAN-1]),
        .a        (sq_scale),
        .b        (grad_line[GRAD_DELAY-1]),
        .out_valid(mean_valid),
        .prod     (mean)
    );

    emp_fp32_add u_new_state (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_pipe[AT_STATE-1]),
        .a        (state_line[STATE_DELAY-1]),
        .b        (mean),
        .out_valid(new_state_valid),
        .sum      (new_state)
    );

    // Root, EPS and reciprocal
    wire [FP_W-1:0] root;
    wire [FP_W-1:0] denom;
    wire [FP_W-1:0] recip;

    emp_fp32_sqrt u_root (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_pipe[AT_SQRT-1]),
        .a        (new_state),
        .out_valid(root_valid),
        .root     (root)
    );

    emp_fp32_add u_denom (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_pipe[AT_EPS-1]),
        .a        (root),
        .b        (eps_line[EPS_DELAY-1]),
        .out_valid(denom_valid),
        .sum      (denom)
    );

    emp_fp32_rcp u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_pipe[AT_RCP-1]),
        .a        (denom),
        .out_valid(recip_valid),
        .recip    (recip)
    );

    // Adagrad step
    wire [FP_W-1:0] adagrad_step;

    emp_fp32_mul u_step (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_pipe[AT_STEP-1]),
        .a        (lrs_line[LRS_TAP-1]),
        .b        (recip),
        .out_valid(step_valid),
        .prod     (adagrad_step)
    );

    assign out_step  = adagrad_pipe[LATENCY-1] ? adagrad_step : lrs_line[LRS_DELAY-1];
    assign out_state = new_state_line[NEW_STATE_DELAY-1];

endmodule
