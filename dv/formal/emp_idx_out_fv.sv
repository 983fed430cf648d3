// Row buffer proof of emp_idx_out: count, room, order, no loss and no
// duplication, and under the abort stop the gap, the conversion of reads and
// the drops of the cut.
module emp_idx_out_fv (
    clk,
    rst_n,
    item_valid,
    item_meta,
    item_base,
    item_stride,
    abort,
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
    input logic [NUM_QUEUES-1:0]          abort;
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
        .abort        (abort),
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

    // Kinds and the aborted view of an entry, as the walker would emit a
    // FAULT(ABORTED) at a read's position
    function automatic logic is_read(logic [ENTRY_W-1:0] entry);
        logic [KIND_W-1:0] kind;
        kind = entry[ROW_LINES_W+RM_KIND_LSB+:KIND_W];
        return kind == KIND_ROW || kind == KIND_GRAD || kind == KIND_UPD;
    endfunction

    function automatic logic is_end(logic [ENTRY_W-1:0] entry);
        return entry[ROW_LINES_W+RM_KIND_LSB+:KIND_W] == KIND_END;
    endfunction

    function automatic logic [ENTRY_W-1:0] aborted(logic [ENTRY_W-1:0] entry);
        logic [RM_W-1:0] meta;
        logic [RM_W-1:0] keep;
        logic [RM_W-1:0] fault;
        meta = entry[ROW_LINES_W+:RM_W];
        keep = '0;
        fault = '0;
        keep[RM_JSLOT_LSB+:JSLOT_W] = '1;
        keep[RM_DOMAIN_LSB+:DOMAIN_W] = '1;
        keep[RM_BAG_LSB+:BAG_W] = '1;
        keep[RM_DIM_LSB+:DIM_W] = '1;
        keep[RM_FMT_LSB+:FMT_W] = '1;
        keep[RM_MODE_LSB+:MODE_W] = '1;
        keep[RM_SLOT_LSB+:SLOT_W] = '1;
        keep[RM_UPD_BIT] = 1'b1;
        keep[RM_STATE_BIT] = 1'b1;
        if (meta[RM_UPD_BIT]) keep[RM_ENTRY_LSB+:IDX_ENTRY_W] = '1;
        fault[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
        fault[RM_CODE_LSB+:CODE_W] = CODE_ABORTED;
        fault[RM_WEIGHT_LSB+:FP_W] = 32'h3F80_0000;
        fault[RM_NLINES_LSB+:ROW_LINES_W] = ROW_LINES_W'(1);
        return {(meta & keep) | fault, ROW_LINES_W'(1)};
    endfunction

    // Design state per queue
    logic [NUM_QUEUES-1:0]       push;
    logic [NUM_QUEUES-1:0]       inflight_s1;
    logic [NUM_QUEUES-1:0]       pop_late;
    logic [NUM_QUEUES-1:0]       stop_seen;
    logic [NUM_QUEUES-1:0]       cut;
    logic [CNT_W-1:0]            used       [NUM_QUEUES];
    logic [CNT_W-1:0]            shown      [NUM_QUEUES];
    logic [DEPTH*ENTRY_W-1:0]    entries    [NUM_QUEUES];
    logic [ENTRY_W-1:0]          stored     [NUM_QUEUES];
    logic [ENTRY_W-1:0]          push_data;

    assign push_data = u_out.push_data;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_state
        assign push[q]        = u_out.s2_valid && u_out.s2_queue == QUEUE_W'(q);
        assign inflight_s1[q] = u_out.s1_valid && u_out.s1_queue == QUEUE_W'(q);
        assign pop_late[q]    = u_out.g_rowq[q].pop_late;
        assign stop_seen[q]   = u_out.g_rowq[q].stop_seen;
        assign cut[q]         = u_out.g_rowq[q].cut;
        assign used[q]        = u_out.g_rowq[q].used;
        assign shown[q]       = u_out.count_all[q*CNT_W+:CNT_W];
        assign entries[q]     = u_out.g_rowq[q].entries;
        assign stored[q]      = pop_late[q] ? entries[q][ENTRY_W+:ENTRY_W] : entries[q][0+:ENTRY_W];
    end

    // Entries pushed minus entries taken. The pop is free in every cycle, and
    // one without an entry held must be ignored. The stop is the abort of the
    // cycle before. A pop of a read shown as FAULT(ABORTED) opens the cut, in
    // which every entry but END leaves without a pop, and the END's pop
    // closes it. Which entry is at the head comes from the design's storage,
    // which the followed entry below ties to the entries pushed.
    logic [CNT_W:0]        level  [NUM_QUEUES];
    logic [NUM_QUEUES-1:0] stop_m;
    logic [NUM_QUEUES-1:0] cut_m;
    logic [NUM_QUEUES-1:0] leave_q;
    logic [NUM_QUEUES-1:0] pop_ok;
    logic [NUM_QUEUES-1:0] gap;
    logic [NUM_QUEUES-1:0] drop;
    logic [NUM_QUEUES-1:0] leave;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_level
        wire head_read = is_read(stored[q]);
        wire head_end  = is_end(stored[q]);

        assign pop_ok[q] = sched_row_pop[q] && level[q] != '0;
        assign gap[q]    = abort[q] != stop_m[q];
        assign drop[q]   = cut_m[q] && level[q] != '0 && !head_end;
        assign leave[q]  = pop_ok[q] || drop[q];

        always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
                level[q]   <= '0;
                stop_m[q]  <= 1'b0;
                cut_m[q]   <= 1'b0;
                leave_q[q] <= 1'b0;
            end else begin
                level[q]   <= level[q] + (CNT_W + 1)'(push[q]) - (CNT_W + 1)'(leave[q]);
                stop_m[q]  <= abort[q];
                leave_q[q] <= leave[q];
                if (pop_ok[q] && stop_m[q] && head_read) begin
                    cut_m[q] <= 1'b1;
                end else if (pop_ok[q] && head_end) begin
                    cut_m[q] <= 1'b0;
                end
            end
        end
    end

    // Count, valid, gap, room and the flags. An entry leaves without a pop
    // only inside the cut, and never an END.
    logic [NUM_QUEUES-1:0] count_ok;
    logic [NUM_QUEUES-1:0] valid_ok;
    logic [NUM_QUEUES-1:0] gap_ok;
    logic [NUM_QUEUES-1:0] no_read_ok;
    logic [NUM_QUEUES-1:0] leave_ok;
    logic [NUM_QUEUES-1:0] room_ok;
    logic [NUM_QUEUES-1:0] held_ok;
    logic [NUM_QUEUES-1:0] late_ok;
    logic [NUM_QUEUES-1:0] flags_ok;

    for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_checks
        wire [ENTRY_W-1:0] view = {idx_row_meta[q*RM_W+:RM_W], idx_row_split[q*ROW_LINES_W+:ROW_LINES_W]};

        assign count_ok[q]   = {1'b0, shown[q]} == level[q];
        assign valid_ok[q]   = idx_row_valid[q] == (level[q] != '0 && !gap[q] && !drop[q]);
        assign gap_ok[q]     = !(gap[q] && idx_row_valid[q]);
        assign no_read_ok[q] = !(idx_row_valid[q] && stop_m[q] && is_read(view));
        assign leave_ok[q]   = pop_late[q] == leave_q[q];
        assign room_ok[q]    = level[q] + (CNT_W + 1)'(push[q]) <= DEPTH;
        assign held_ok[q]    = level[q] + (CNT_W + 1)'(inflight_s1[q]) + (CNT_W + 1)'(push[q]) <= DEPTH;
        assign late_ok[q]    = used[q] == shown[q] + CNT_W'(pop_late[q]) && used[q] <= DEPTH;
        assign flags_ok[q]   = stop_seen[q] == stop_m[q] && cut[q] == cut_m[q];
    end

    a_count: assert property (@(posedge clk) disable iff (!rst_n) &count_ok);
    a_head_valid: assert property (@(posedge clk) disable iff (!rst_n) &valid_ok);
    a_gap: assert property (@(posedge clk) disable iff (!rst_n) &gap_ok);
    a_no_read: assert property (@(posedge clk) disable iff (!rst_n) &no_read_ok);
    a_drop_in_cut: assert property (@(posedge clk) disable iff (!rst_n) &leave_ok);
    a_room: assert property (@(posedge clk) disable iff (!rst_n) &room_ok);
    a_held: assert property (@(posedge clk) disable iff (!rst_n) &held_ok);
    a_late_pop: assert property (@(posedge clk) disable iff (!rst_n) &late_ok);
    a_flags: assert property (@(posedge clk) disable iff (!rst_n) &flags_ok);

    // One pushed entry of free choice is followed to the head of its queue.
    // It must show there after exactly as many departures as entries were
    // ahead of it, with its own data or, while the stop is up and it is a
    // read, as FAULT(ABORTED) at its position. It leaves by a pop or, inside
    // the cut, unshown. So each queue keeps push order and neither loses nor
    // repeats an entry, and every entry is shown unless the cut drops it.
    logic               tracking;
    logic [QUEUE_W-1:0] queue;
    logic [CNT_W:0]     ahead;
    logic [ENTRY_W-1:0] value;
    logic               late_start;

    wire leaving = tracking && leave[queue] && ahead == '0;
    wire start   = track && push[track_queue] && (!tracking || leaving);

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tracking    <= 1'b0;
            queue       <= '0;
            ahead       <= '0;
            late_start  <= 1'b0;
        end else if (start) begin
            tracking    <= 1'b1;
            queue       <= track_queue;
            ahead       <= level[track_queue] - (CNT_W + 1)'(leave[track_queue]);
            late_start  <= pop_late[track_queue];
        end else if (tracking && leave[queue]) begin
            tracking    <= (ahead != '0);
            ahead       <= ahead - 1'b1;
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
    wire               value_read = is_read(value);
    wire               convert = stop_m[queue] && value_read;
    wire [ENTRY_W-1:0] value_view = convert ? aborted(value) : value;
    wire [ADDR_W-1:0]  value_addr = (value_read && !convert) ? value[ROW_LINES_W+RM_DETAIL_LSB+:ADDR_W] : '0;
    wire [CNT_W:0]     slot = ahead + (CNT_W + 1)'(pop_late[queue]);
    wire               at_head = tracking && ahead == '0;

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
        !(at_head && !drop[queue]) || (head == value_view && head_addr == value_addr));
    a_dropped: assert property (@(posedge clk) disable iff (!rst_n)
        !(at_head && drop[queue]) || !is_end(value));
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

    // Stop: a read popped in the gap cycle as it was, a read shown and popped
    // as FAULT(ABORTED), an entry dropped in the cut, and the END that closes
    // the cut
    c_gap_pop: cover property (@(posedge clk) disable iff (!rst_n)
        at_head && gap[queue] && !stop_m[queue] && value_read && pop_ok[queue]);
    c_converted_pop: cover property (@(posedge clk) disable iff (!rst_n)
        at_head && convert && pop_ok[queue] && !drop[queue]);
    c_dropped: cover property (@(posedge clk) disable iff (!rst_n)
        at_head && drop[queue] && !pop_ok[queue]);
    c_cut_end: cover property (@(posedge clk) disable iff (!rst_n)
        at_head && cut_m[queue] && is_end(value) && pop_ok[queue]);

endmodule
