// Row buffer proof of emp_idx_out: count, room, order, no loss and no duplication.
module emp_idx_out_fv (
    clk,
    rst_n,
    item_valid,
    item_meta,
    item_base,
    item_stride,
    sched_row_pop,
    track,
    track_queue
);

`include "emp_defs.vh"

    localparam DEPTH   = 4;
    localparam CNT_W   = 3;
    localparam ENTRY_W = RM_W + ROW_LINES_W;

    input logic                           clk;
    input logic                           rst_n;
    input logic [NUM_QUEUES-1:0]          item_valid;
    input logic [NUM_QUEUES*RM_W-1:0]     item_meta;
    input logic [NUM_QUEUES*ADDR_W-1:0]   item_base;
    input logic [NUM_QUEUES*STRIDE_W-1:0] item_stride;
    input logic [NUM_QUEUES-1:0]          sched_row_pop;
    input logic                           track;
    input logic [QUEUE_W-1:0]             track_queue;

    logic [NUM_QUEUES-1:0]             item_grant;
    logic [NUM_QUEUES-1:0]             idx_row_valid;
    logic [NUM_QUEUES*RM_W-1:0]        idx_row_meta;
    logic [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr;
    logic [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;

    emp_idx_out u_out (
        .clk          (clk),
        .rst_n        (rst_n),
        .item_valid   (item_valid),
        .item_grant   (item_grant),
        .item_meta    (item_meta),
        .item_base    (item_base),
        .item_stride  (item_stride),
        .idx_row_valid(idx_row_valid),
        .idx_row_meta (idx_row_meta),
        .idx_row_addr (idx_row_addr),
        .idx_row_split(idx_row_split),
        .sched_row_pop(sched_row_pop)
    );

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    // Design state per queue
    logic [NUM_QUEUES-1:0]       push;
    logic [NUM_QUEUES-1:0]       inflight_s1;
    logic [NUM_QUEUES-1:0]       pop_late;
    logic [CNT_W-1:0]            used       [NUM_QUEUES];
    logic [CNT_W-1:0]            shown      [NUM_QUEUES];
    logic [DEPTH*ENTRY_W-1:0]    entries    [NUM_QUEUES];
    logic [ENTRY_W-1:0]          push_data;

    assign push_data = u_out.push_data;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_state
        assign push[q]        = u_out.s2_valid && u_out.s2_queue == QUEUE_W'(q);
        assign inflight_s1[q] = u_out.s1_valid && u_out.s1_queue == QUEUE_W'(q);
        assign pop_late[q]    = u_out.g_rowq[q].pop_late;
        assign used[q]        = u_out.g_rowq[q].used;
        assign shown[q]       = u_out.count_all[q*CNT_W+:CNT_W];
        assign entries[q]     = u_out.g_rowq[q].entries;
    end

    // Entries pushed minus entries popped. The pop is free in every cycle, and
    // one without a shown entry must be ignored.
    logic [CNT_W:0]        level  [NUM_QUEUES];
    logic [NUM_QUEUES-1:0] pop_ok;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_level
        assign pop_ok[q] = sched_row_pop[q] && level[q] != '0;

        always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
                level[q] <= '0;
            end else begin
                level[q] <= level[q] + (CNT_W + 1)'(push[q]) - (CNT_W + 1)'(pop_ok[q]);
            end
        end
    end

    // Count, valid and room
    logic [NUM_QUEUES-1:0] count_ok;
    logic [NUM_QUEUES-1:0] valid_ok;
    logic [NUM_QUEUES-1:0] room_ok;
    logic [NUM_QUEUES-1:0] held_ok;
    logic [NUM_QUEUES-1:0] late_ok;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_checks
        assign count_ok[q] = {1'b0, shown[q]} == level[q];
        assign valid_ok[q] = idx_row_valid[q] == (level[q] != '0);
        assign room_ok[q]  = level[q] + (CNT_W + 1)'(push[q]) <= DEPTH;
        assign held_ok[q]  = level[q] + (CNT_W + 1)'(inflight_s1[q]) + (CNT_W + 1)'(push[q]) <= DEPTH;
        assign late_ok[q]  = used[q] == shown[q] + CNT_W'(pop_late[q]) && used[q] <= DEPTH;
    end

    a_count: assert property (@(posedge clk) disable iff (!rst_n) &count_ok);
    a_head_valid: assert property (@(posedge clk) disable iff (!rst_n) &valid_ok);
    a_room: assert property (@(posedge clk) disable iff (!rst_n) &room_ok);
    a_held: assert property (@(posedge clk) disable iff (!rst_n) &held_ok);
    a_late_pop: assert property (@(posedge clk) disable iff (!rst_n) &late_ok);

    // One pushed entry of free choice is followed to the head of its queue.
    // It must show there with its own data after exactly as many pops as
    // entries were ahead of it, so each queue keeps push order and neither
    // drops nor repeats an entry.
    logic               tracking;
    logic [QUEUE_W-1:0] queue;
    logic [CNT_W:0]     ahead;
    logic [ENTRY_W-1:0] value;
    logic               late_start;

    wire leaving = tracking && pop_ok[queue] && ahead == '0;
    wire start   = track && push[track_queue] && (!tracking || leaving);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tracking   <= 1'b0;
            queue      <= '0;
            ahead      <= '0;
            late_start <= 1'b0;
        end else if (start) begin
            tracking   <= 1'b1;
            queue      <= track_queue;
            ahead      <= level[track_queue] - (CNT_W + 1)'(pop_ok[track_queue]);
            late_start <= pop_late[track_queue];
        end else if (tracking && pop_ok[queue]) begin
            tracking <= (ahead != '0);
            ahead    <= ahead - 1'b1;
        end
    end

    always_ff @(posedge clk) begin
        if (start) begin
            value <= push_data;
        end
    end

    // Followed entry at the head and in the buffer
    wire [ENTRY_W-1:0] head = {idx_row_meta[queue*RM_W+:RM_W], idx_row_split[queue*ROW_LINES_W+:ROW_LINES_W]};
    wire [ADDR_W-1:0]  head_addr = idx_row_addr[queue*ADDR_W+:ADDR_W];
    wire [KIND_W-1:0]  value_kind = value[ROW_LINES_W+RM_KIND_LSB+:KIND_W];
    wire               value_read = value_kind == KIND_ROW || value_kind == KIND_GRAD || value_kind == KIND_UPD;
    wire [ADDR_W-1:0]  value_addr = value_read ? value[ROW_LINES_W+RM_DETAIL_LSB+:ADDR_W] : '0;
    wire [CNT_W:0]     slot = ahead + (CNT_W + 1)'(pop_late[queue]);

    logic stored_ok;

    always_comb begin
        stored_ok = 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
            if (slot == k) stored_ok = entries[queue][k*ENTRY_W+:ENTRY_W] == value;
        end
    end

    a_ahead_held: assert property (@(posedge clk) disable iff (!rst_n)
        !tracking || ahead < level[queue]);
    a_head_data: assert property (@(posedge clk) disable iff (!rst_n)
        !(tracking && ahead == '0) || (idx_row_valid[queue] && head == value && head_addr == value_addr));
    a_stored: assert property (@(posedge clk) disable iff (!rst_n)
        !tracking || stored_ok);

    // The case of the row buffer review: A, B and C held, A popped, and D
    // pushed in the next cycle behind C, then D shown after B and C leave
    c_push_after_pop: cover property (@(posedge clk) disable iff (!rst_n)
        start && pop_late[track_queue] && level[track_queue] == 2);
    c_shown_after_late_push: cover property (@(posedge clk) disable iff (!rst_n)
        tracking && late_start && ahead == '0 && pop_ok[queue]);
    c_full: cover property (@(posedge clk) disable iff (!rst_n)
        level[0] == DEPTH && tracking && queue == '0 && ahead == DEPTH - 1);

endmodule
