// FIFO proof of emp_idx_buf: count, order, no loss and no duplication.
module emp_idx_buf_fv #(
    parameter WIDTH    = 2,
    parameter DEPTH    = 4,
    parameter CNT_W    = 3,
    parameter PUSH_MAX = 1,
    parameter PUSH_W   = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [PUSH_W-1:0]         push_count,
    input logic [PUSH_MAX*WIDTH-1:0] push_data,
    input logic                      pop,
    input logic                      track,
    input logic [PUSH_W-1:0]         track_lane
);

    logic             head_valid;
    logic [WIDTH-1:0] head_data;
    logic [CNT_W-1:0] count;

    emp_idx_buf #(
        .WIDTH   (WIDTH),
        .DEPTH   (DEPTH),
        .CNT_W   (CNT_W),
        .PUSH_MAX(PUSH_MAX),
        .PUSH_W  (PUSH_W)
    ) u_buf (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_count(push_count),
        .push_data (push_data),
        .pop       (pop),
        .head_valid(head_valid),
        .head_data (head_data),
        .count     (count)
    );

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    // Entries pushed minus entries popped
    logic [CNT_W:0] level;
    wire            pop_ok = pop && level != '0;
    wire [CNT_W:0]  pushed = {{(CNT_W + 1 - PUSH_W) {1'b0}}, push_count};

    // No overflow. emp_idx_fill counts room without the pop of the same
    // cycle, but we also let a push take the entry that pop frees.
    always_comb begin
        assume (pushed <= PUSH_MAX);
        assume (level + pushed - {{CNT_W{1'b0}}, pop_ok} <= DEPTH);
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            level <= '0;
        end else begin
            level <= level + pushed - {{CNT_W{1'b0}}, pop_ok};
        end
    end

    a_count: assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, count} == level);
    a_head_valid: assert property (@(posedge clk) disable iff (!rst_n)
        head_valid == (level != '0));

    // One pushed entry of free choice is followed to the head. It must show
    // there with its own data after exactly as many pops as entries were
    // ahead of it, so the FIFO keeps order and neither drops nor repeats.
    logic             tracking;
    logic [CNT_W:0]   ahead;
    logic [WIDTH-1:0] value;

    wire            lane_ok = track_lane < push_count;
    wire [CNT_W:0]  lane = {{(CNT_W + 1 - PUSH_W) {1'b0}}, track_lane};
    wire            start = track && lane_ok && !(tracking && !(pop_ok && ahead == '0));

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tracking <= 1'b0;
            ahead    <= '0;
        end else if (start) begin
            tracking <= 1'b1;
            ahead    <= level - {{CNT_W{1'b0}}, pop_ok} + lane;
        end else if (tracking && pop_ok) begin
            tracking <= (ahead != '0);
            ahead    <= ahead - 1'b1;
        end
    end

    logic [WIDTH-1:0] lane_data;

    always_comb begin
        lane_data = '0;
        for (int j = 0; j < PUSH_MAX; j++) begin
            if (track_lane == j) lane_data = push_data[j*WIDTH+:WIDTH];
        end
    end

    always_ff @(posedge clk) begin
        if (start) begin
            value <= lane_data;
        end
    end

    a_ahead_held: assert property (@(posedge clk) disable iff (!rst_n)
        !tracking || ahead < level);
    a_head_data: assert property (@(posedge clk) disable iff (!rst_n)
        !(tracking && ahead == '0) || (head_valid && head_data == value));

    // Full with the tracked entry last, and a refill to full during a pop
    c_full: cover property (@(posedge clk) disable iff (!rst_n)
        level == DEPTH && tracking && ahead == DEPTH - 1);
    c_fill_while_pop: cover property (@(posedge clk) disable iff (!rst_n)
        pop_ok && pushed == PUSH_MAX && level + pushed == DEPTH);

endmodule
