// Sum of squares of an Adagrad gradient and its mean G = RN(Q * RN(1/dim)).
// Each line's 16 squares are added into four partials per lane, picked by
// the group number mod 4, with the adder output forwarded to a line four
// groups later. After the last line the same 16 adders combine the partials
// and then the lanes pairwise in six levels, and one multiply scales Q.
module emp_upd_grad (
    clk,
    rst_n,
    line_valid,
    line_data,
    line_group,
    line_first,
    line_last,
    line_dim,
    line_domain,
    line_gslot,
    busy,
    busy_domain,
    g_valid,
    g_domain,
    g_gslot,
    g_value
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Gradient lines of an Adagrad GRAD
    input wire line_valid;
    input wire [LINE_BITS-1:0] line_data;
    input wire [UPD_GROUP_W-1:0] line_group;
    input wire line_first;
    input wire line_last;
    input wire [DIM_W-1:0] line_dim;
    input wire [DOMAIN_W-1:0] line_domain;
    input wire line_gslot;

    // From the first line until G is written
    output wire busy;
    output wire [DOMAIN_W-1:0] busy_domain;

    // Finished G
    output wire g_valid;
    output wire [DOMAIN_W-1:0] g_domain;
    output wire g_gslot;
    output wire [FP_W-1:0] g_value;

    localparam MUL_LAT = 3;
    localparam ADD_LAT = 4;
    localparam RECIP_LAT = 28;
    localparam STEP_W = 6;
    localparam LANE_MASK_W = UPD_LANES;
    localparam [LANE_MASK_W-1:0] MASK_ALL = {LANE_MASK_W{1'b1}};

    // Reduction schedule, in cycles after the last line enters the squares.
    // Every level waits for the previous one to be written back, which takes
    // the multiply, the adder and one cycle.
    localparam [STEP_W-1:0] STEP_PAIR_LOW = MUL_LAT + ADD_LAT + 1;
    localparam [STEP_W-1:0] STEP_PAIR_HIGH = STEP_PAIR_LOW + 1;
    localparam [STEP_W-1:0] STEP_LANE = STEP_PAIR_HIGH + ADD_LAT + 1;
    localparam [STEP_W-1:0] STEP_TREE8 = STEP_LANE + ADD_LAT + 1;
    localparam [STEP_W-1:0] STEP_TREE4 = STEP_TREE8 + ADD_LAT + 1;
    localparam [STEP_W-1:0] STEP_TREE2 = STEP_TREE4 + ADD_LAT + 1;
    localparam [STEP_W-1:0] STEP_TREE1 = STEP_TREE2 + ADD_LAT + 1;
    localparam [STEP_W-1:0] STEP_SCALE = STEP_TREE1 + ADD_LAT + 1;

    // Adder write-back targets
    localparam [1:0] DEST_P0 = 2'd0;
    localparam [1:0] DEST_P2 = 2'd2;

    // Control
    localparam STATE_W = 2;
    localparam [STATE_W-1:0] ST_IDLE = 2'd0;
    localparam [STATE_W-1:0] ST_ACCUM = 2'd1;
    localparam [STATE_W-1:0] ST_REDUCE = 2'd2;

    reg [STATE_W-1:0]  state;
    reg [STEP_W-1:0]   step;
    reg [DOMAIN_W-1:0] domain_q;
    reg                gslot_q;
    reg [PARTIALS-1:0] written;

    wire start = line_valid && line_first;
    wire finish_lines = line_valid && line_last;
    // Squares of the last lines are still added in the first steps of the
    // reduction, so the reduction operands take over only from its first issue
    wire reducing = (state == ST_REDUCE) && (step >= STEP_PAIR_LOW);

    assign busy        = (state != ST_IDLE);
    assign busy_domain = domain_q;

    // Squares
    wire [FP_W-1:0]    sq_value[0:UPD_LANES-1];
    reg  [MUL_LAT-1:0] sq_valid_pipe;
    reg  [1:0]         sq_part_pipe [0:MUL_LAT-1];
    reg  [MUL_LAT-1:0] sq_fresh_pipe;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            sq_valid_pipe <= {MUL_LAT{1'b0}};
        end else begin
            sq_valid_pipe <= {sq_valid_pipe[MUL_LAT-2:0], line_valid};
        end
    end

    always @(posedge clk) begin : sq_ctl
        integer k;
        sq_part_pipe[0]  <= line_group[1:0];
        sq_fresh_pipe[0] <= (line_group < 5'd4);
        for (k = 1; k < MUL_LAT; k = k + 1) begin
            sq_part_pipe[k]  <= sq_part_pipe[k-1];
            sq_fresh_pipe[k] <= sq_fresh_pipe[k-1];
        end
    end

    wire       sq_valid = sq_valid_pipe[MUL_LAT-1];
    wire [1:0] sq_part = sq_part_pipe[MUL_LAT-1];
    wire       sq_fresh = sq_fresh_pipe[MUL_LAT-1];

    // Adder issue control
    reg                   add_issue;
    reg [1:0]             add_dest;
    reg [LANE_MASK_W-1:0] add_mask;

    always @(*) begin
        add_issue = sq_valid;
        add_dest  = sq_part;
        add_mask  = MASK_ALL;
        if (reducing) begin
            add_issue = 1'b0;
            add_dest  = DEST_P0;
            case (step)
                STEP_PAIR_LOW: add_issue = 1'b1;
                STEP_PAIR_HIGH: begin
                    add_issue = 1'b1;
                    add_dest  = DEST_P2;
                end
                STEP_LANE: add_issue = 1'b1;
                STEP_TREE8: begin
                    add_issue = 1'b1;
                    add_mask  = {{(LANE_MASK_W - 8) {1'b0}}, 8'hFF};
                end
                STEP_TREE4: begin
                    add_issue = 1'b1;
                    add_mask  = {{(LANE_MASK_W - 4) {1'b0}}, 4'hF};
                end
                STEP_TREE2: begin
                    add_issue = 1'b1;
                    add_mask  = {{(LANE_MASK_W - 2) {1'b0}}, 2'h3};
                end
                STEP_TREE1: begin
                    add_issue = 1'b1;
                    add_mask  = {{(LANE_MASK_W - 1) {1'b0}}, 1'b1};
                end
                default: ;
            endcase
        end
    end

    reg [ADD_LAT-1:0]     add_valid_pipe;
    reg [1:0]             add_dest_pipe [0:ADD_LAT-1];
    reg [LANE_MASK_W-1:0] add_mask_pipe [0:ADD_LAT-1];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            add_valid_pipe <= {ADD_LAT{1'b0}};
        end else begin
            add_valid_pipe <= {add_valid_pipe[ADD_LAT-2:0], add_issue};
        end
    end

    always @(posedge clk) begin : add_ctl
        integer k;
        add_dest_pipe[0] <= add_dest;
        add_mask_pipe[0] <= add_mask;
        for (k = 1; k < ADD_LAT; k = k + 1) begin
            add_dest_pipe[k] <= add_dest_pipe[k-1];
            add_mask_pipe[k] <= add_mask_pipe[k-1];
        end
    end

    wire                   add_done = add_valid_pipe[ADD_LAT-1];
    wire [1:0]             add_done_dest = add_dest_pipe[ADD_LAT-1];
    wire [LANE_MASK_W-1:0] add_done_mask = add_mask_pipe[ADD_LAT-1];

    // Lanes
    wire [FP_W-1:0] sum_value[0:UPD_LANES-1];
    reg  [FP_W-1:0] partial[0:UPD_LANES-1][0:PARTIALS-1];

    genvar lane;
    generate
        for (lane = 0; lane < UPD_LANES; lane = lane + 1) begin : g_lane
            wire [FP_W-1:0] g_elem = line_data[lane*FP_W+:FP_W];

            // The cores' own valid outputs repeat the control pipes above
            /* verilator lint_off UNUSEDSIGNAL */
            wire            square_valid;
            wire            add_valid_lane;
            /* verilator lint_on UNUSEDSIGNAL */

            emp_fp32_mul u_square (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (line_valid),
                .a        (g_elem),
                .b        (g_elem),
                .out_valid(square_valid),
                .prod     (sq_value[lane])
            );

            // Partial of the square's group, taken from the adder output when
            // the previous add into it finishes in this cycle
            wire            forward = add_done && (add_done_dest == sq_part);
            wire [FP_W-1:0] acc_in = sq_fresh ? {FP_W{1'b0}} : forward ? sum_value[lane] : partial[lane][sq_part];

            // Partials that got no square stay +0
            wire [FP_W-1:0] part0 = written[0] ? partial[lane][0] : {FP_W{1'b0}};
            wire [FP_W-1:0] part1 = written[1] ? partial[lane][1] : {FP_W{1'b0}};
            wire [FP_W-1:0] part2 = written[2] ? partial[lane][2] : {FP_W{1'b0}};
            wire [FP_W-1:0] part3 = written[3] ? partial[lane][3] : {FP_W{1'b0}};

            // Lane pair of the tree levels
            wire [FP_W-1:0] tree_a;
            wire [FP_W-1:0] tree_b;
            if (lane < UPD_LANES / 2) begin : g_tree
                assign tree_a = partial[2*lane][0];
                assign tree_b = partial[2*lane+1][0];
            end else begin : g_no_tree
                assign tree_a = {FP_W{1'b0}};
                assign tree_b = {FP_W{1'b0}};
            end

            reg [FP_W-1:0] op_a;
            reg [FP_W-1:0] op_b;

            always @(*) begin
                op_a = sq_value[lane];
                op_b = acc_in;
                if (reducing) begin
                    if (step == STEP_PAIR_LOW) begin
                        op_a = part0;
                        op_b = part1;
                    end else if (step == STEP_PAIR_HIGH) begin
                        op_a = part2;
                        op_b = part3;
                    end else if (step == STEP_LANE) begin
                        op_a = partial[lane][0];
                        op_b = partial[lane][2];
                    end else begin
                        op_a = tree_a;
                        op_b = tree_b;
                    end
                end
            end

            emp_fp32_add u_add (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (add_issue),
                .a        (op_a),
                .b        (op_b),
                .out_valid(add_valid_lane),
                .sum      (sum_value[lane])
            );

            always @(posedge clk) begin
                if (add_done && add_done_mask[lane]) begin
                    partial[lane][add_done_dest] <= sum_value[lane];
                end
            end
        end
    endgenerate

    // Reciprocal of the dimension
    wire            rdim_valid;
    wire [FP_W-1:0] rdim_value;
    reg  [FP_W-1:0] rdim_q;

    emp_fp32_recip #(
        .LATENCY(RECIP_LAT)
    ) u_rdim (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (start),
        .len      ({{(LEN_W - DIM_W) {1'b0}}, line_dim}),
        .out_valid(rdim_valid),
        .recip    (rdim_value)
    );

    always @(posedge clk) begin
        if (rdim_valid) begin
            rdim_q <= rdim_value;
        end
    end

    // Scale Q
    wire scale_issue = reducing && (step == STEP_SCALE);

    emp_fp32_mul u_scale (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (scale_issue),
        .a        (partial[0][0]),
        .b        (rdim_q),
        .out_valid(g_valid),
        .prod     (g_value)
    );

    assign g_domain = domain_q;
    assign g_gslot  = gslot_q;

    // Sequencer
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state    <= ST_IDLE;
            step     <= {STEP_W{1'b0}};
            domain_q <= {DOMAIN_W{1'b0}};
            gslot_q  <= 1'b0;
            written  <= {PARTIALS{1'b0}};
        end else begin
            if (start) begin
                domain_q <= line_domain;
                gslot_q  <= line_gslot;
                written  <= {PARTIALS{1'b0}};
            end
            if (line_valid) begin
                written[line_group[1:0]] <= 1'b1;
            end

            case (state)
                ST_IDLE: begin
                    if (start) begin
                        state <= finish_lines ? ST_REDUCE : ST_ACCUM;
                        step  <= {STEP_W{1'b0}};
                    end
                end
                ST_ACCUM: begin
                    if (finish_lines) begin
                        state <= ST_REDUCE;
                        step  <= {STEP_W{1'b0}};
                    end
                end
                default: begin
                    step <= step + 1'b1;
                    if (g_valid) begin
                        state <= ST_IDLE;
                    end
                end
            endcase
        end
    end

endmodule
