// Interface checks for emp_idx, bound into every instance.
module emp_idx_chk (
    clk,
    rst_n,
    dfetch_job_valid,
    idx_job_ready,
    sched_idx_room,
    idx_rd_valid,
    sched_idx_rd_ready,
    idx_rd_queue,
    idx_rd_domain,
    idx_rd_addr,
    idx_rd_beats,
    idx_rd_sline,
    rdq_stage_valid,
    rdq_stage_line,
    idx_row_valid,
    idx_row_meta,
    idx_row_addr,
    idx_row_split,
    sched_row_pop,
    abort_s1,
    pending_flat
);

`include "emp_defs.vh"

    localparam USE_W = 5;

    input logic                            clk;
    input logic                            rst_n;
    input logic                            dfetch_job_valid;
    input logic                            idx_job_ready;
    input logic [NUM_DOMAINS-1:0]          sched_idx_room;
    input logic                            idx_rd_valid;
    input logic                            sched_idx_rd_ready;
    input logic [QUEUE_W-1:0]              idx_rd_queue;
    input logic [DOMAIN_W-1:0]             idx_rd_domain;
    input logic [ADDR_W-1:0]               idx_rd_addr;
    input logic [CTL_BEATS_W-1:0]          idx_rd_beats;
    input logic [STAGE_ID_W-1:0]           idx_rd_sline;
    input logic                            rdq_stage_valid;
    input logic [STAGE_ID_W-1:0]           rdq_stage_line;
    input logic [NUM_QUEUES-1:0]           idx_row_valid;
    input logic [NUM_QUEUES*RM_W-1:0]      idx_row_meta;
    input logic [NUM_QUEUES*ADDR_W-1:0]    idx_row_addr;
    input logic [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    input logic [NUM_QUEUES-1:0]           sched_row_pop;
    input logic [NUM_QUEUES-1:0]           abort_s1;
    input logic [NUM_QUEUES*USE_W-1:0]     pending_flat;

    // Registered stop of the cycle before
    logic [NUM_QUEUES-1:0] abort_prev;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) abort_prev <= '0;
        else abort_prev <= abort_s1;
    end


    // Array read offer
    property p_rd_hold;
        @(posedge clk) disable iff (!rst_n)
        idx_rd_valid && !sched_idx_rd_ready |=> idx_rd_valid && $stable(idx_rd_addr) &&
                                                $stable(idx_rd_beats) && $stable(idx_rd_sline) &&
                                                $stable(idx_rd_queue);
    endproperty
    a_rd_hold: assert property (p_rd_hold);

    property p_rd_shape;
        @(posedge clk) disable iff (!rst_n)
        idx_rd_valid |-> (idx_rd_beats >= 3'd1) && (idx_rd_beats <= 3'd4) &&
                         (idx_rd_addr[5:0] == 6'd0) &&
                         ({1'b0, idx_rd_addr[7:6]} + idx_rd_beats <= 3'd4) &&
                         (idx_rd_sline[7:4] == idx_rd_queue) &&
                         ({1'b0, idx_rd_sline[3:0]} + {2'b00, idx_rd_beats} <= 5'd16);
    endproperty
    a_rd_shape: assert property (p_rd_shape);

    // An offer is made only for a domain with room, so it never waits on a
    // blocked domain
    property p_rd_room;
        @(posedge clk) disable iff (!rst_n)
        idx_rd_valid |-> sched_idx_room[idx_rd_domain];
    endproperty
    a_rd_room: assert property (p_rd_room);

    // Reads of a stopped queue: an array read is offered at the latest in
    // the first cycle of the registered stop, and is taken in that cycle
    property p_rd_stop;
        @(posedge clk) disable iff (!rst_n)
        idx_rd_valid |-> !(abort_s1[idx_rd_queue] && abort_prev[idx_rd_queue]);
    endproperty
    a_rd_stop: assert property (p_rd_stop);

    // No beat lands for a queue with nothing in flight
    property p_land_expected;
        @(posedge clk) disable iff (!rst_n)
        rdq_stage_valid |-> (pending_flat[rdq_stage_line[7:4]*USE_W+:USE_W] != 5'd0);
    endproperty
    a_land_expected: assert property (p_land_expected);

    // Job intake is closed in reset
    emp_reset_ready_chk #(
        .UNIT ("emp_idx")
    ) u_reset_ready (
        .clk  (clk),
        .rst_n(rst_n),
        .ready(idx_job_ready)
    );

    // Row heads: pops only with a head, and a head holds until popped. In
    // the cycle the registered stop rises or drops the head is hidden with
    // its payload held, and a pop may still take it there.
    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_q
            wire stop_change = abort_s1[q] != abort_prev[q];

            property p_pop_valid;
                @(posedge clk) disable iff (!rst_n)
                sched_row_pop[q] |-> idx_row_valid[q] || (stop_change && $past(idx_row_valid[q] &&
                                                                                 !sched_row_pop[q]));
            endproperty
            a_pop_valid: assert property (p_pop_valid);

            property p_head_hold;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] && !sched_row_pop[q] |=> (idx_row_valid[q] || stop_change) &&
                    $stable(idx_row_meta[q*RM_W+:RM_W]) && $stable(idx_row_addr[q*ADDR_W+:ADDR_W]) &&
                    $stable(idx_row_split[q*ROW_LINES_W+:ROW_LINES_W]);
            endproperty
            a_head_hold: assert property (p_head_hold);

            wire [RM_W-1:0]   head_meta = idx_row_meta[q*RM_W+:RM_W];
            wire [KIND_W-1:0] head_kind = head_meta[RM_KIND_LSB+:KIND_W];
            wire              head_read = (head_kind == KIND_ROW) || (head_kind == KIND_GRAD) ||
                                          (head_kind == KIND_UPD);

            // No row read of a stopped queue is popped after the first cycle
            // of the registered stop
            property p_pop_stop;
                @(posedge clk) disable iff (!rst_n)
                sched_row_pop[q] && abort_s1[q] && abort_prev[q] |-> !head_read;
            endproperty
            a_pop_stop: assert property (p_pop_stop);

            property p_row_shape;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] && head_read |->
                    (idx_row_meta[q*RM_W+RM_NLINES_LSB+:ROW_LINES_W] >= 6'd1) &&
                    (idx_row_meta[q*RM_W+RM_NLINES_LSB+:ROW_LINES_W] <= MAX_ROW_LINES) &&
                    (idx_row_split[q*ROW_LINES_W+:ROW_LINES_W] >= 6'd1) &&
                    (idx_row_split[q*ROW_LINES_W+:ROW_LINES_W] <= idx_row_meta[q*RM_W+RM_NLINES_LSB+:ROW_LINES_W]) &&
                    (idx_row_meta[q*RM_W+RM_SKIP_LSB+:4] == idx_row_addr[q*ADDR_W+2+:4]);
            endproperty
            a_row_shape: assert property (p_row_shape);

            property p_kind_legal;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] |-> (head_kind <= KIND_UPD);
            endproperty
            a_kind_legal: assert property (p_kind_legal);

            // The cache bit is for ROW items only, and markers weigh 1.0
            property p_cache_row;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] && idx_row_meta[q*RM_W+RM_CACHE_BIT] |->
                    (idx_row_meta[q*RM_W+RM_KIND_LSB+:KIND_W] == KIND_ROW);
            endproperty
            a_cache_row: assert property (p_cache_row);

            // Mean rows carry RN(1/len), which lies in (0, 1]. The length field
            // of an update item holds its entry, so only gathers check it.
            property p_mean_weight;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] && (idx_row_meta[q*RM_W+RM_MODE_LSB+:MODE_W] == MODE_MEAN) &&
                    ((head_kind <= KIND_ZERO) || (head_kind == KIND_UPD)) |->
                    (idx_row_meta[q*RM_W+RM_WEIGHT_LSB+:FP_W] != 32'd0) &&
                    (idx_row_meta[q*RM_W+RM_WEIGHT_LSB+:FP_W] <= 32'h3F80_0000) &&
                    (head_meta[RM_UPD_BIT] ||
                     ((idx_row_meta[q*RM_W+RM_WEIGHT_LSB+:FP_W] == 32'h3F80_0000) ==
                      (idx_row_meta[q*RM_W+RM_LEN_LSB+:LEN_W] == 24'd1)));
            endproperty
            a_mean_weight: assert property (p_mean_weight);

            // Job order: slots 0, 1, 2, 3, 0 per queue, each closed by END,
            // and after a FAULT only the END of the same job
            localparam [QUEUE_W-1:0] QUEUE_ID = q;
            reg [JSEQ_W-1:0] expect_seq;
            reg              after_fault;
            wire [KIND_W-1:0] pop_kind = idx_row_meta[q*RM_W+RM_KIND_LSB+:KIND_W];

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    expect_seq <= {JSEQ_W{1'b0}};
                    after_fault <= 1'b0;
                end else if (sched_row_pop[q]) begin
                    if (pop_kind == KIND_END) begin
                        expect_seq <= expect_seq + 1'b1;
                        after_fault <= 1'b0;
                    end else if (pop_kind == KIND_FAULT) begin
                        after_fault <= 1'b1;
                    end
                end
            end

            property p_job_order;
                @(posedge clk) disable iff (!rst_n)
                sched_row_pop[q] |-> (idx_row_meta[q*RM_W+RM_JSLOT_LSB+:JSLOT_W] == {QUEUE_ID, expect_seq});
            endproperty
            a_job_order: assert property (p_job_order);

            property p_end_after_fault;
                @(posedge clk) disable iff (!rst_n)
                sched_row_pop[q] && after_fault |-> (pop_kind == KIND_END);
            endproperty
            a_end_after_fault: assert property (p_end_after_fault);

            property p_marker_weight;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] && (head_kind >= KIND_EMPTY) && (head_kind != KIND_UPD) |->
                    (idx_row_meta[q*RM_W+RM_WEIGHT_LSB+:FP_W] == 32'h3F80_0000);
            endproperty
            a_marker_weight: assert property (p_marker_weight);

            // Update fields: GRAD and UPD only in update jobs, no EMPTY there,
            // STATE only with UPD, and no update table entry before emp_sched
            property p_update_kinds;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] |->
                    (head_meta[RM_UPD_BIT] ? (head_kind != KIND_EMPTY) && (head_kind != KIND_ROW) :
                                             (head_kind != KIND_GRAD) && (head_kind != KIND_UPD)) &&
                    (!head_meta[RM_STATE_BIT] || head_meta[RM_UPD_BIT]) &&
                    (head_meta[RM_ENT_LSB+:ENT_W] == {ENT_W{1'b0}});
            endproperty
            a_update_kinds: assert property (p_update_kinds);

            property p_grad_shape;
                @(posedge clk) disable iff (!rst_n)
                idx_row_valid[q] && (head_kind == KIND_GRAD) |->
                    (head_meta[RM_FMT_LSB+:FMT_W] == FMT_GRAD) && !head_meta[RM_LAST_BIT] &&
                    (idx_row_addr[q*ADDR_W+:4] == 4'd0);
            endproperty
            a_grad_shape: assert property (p_grad_shape);

            // In an update job every bag's UPD and ZERO items follow its GRAD,
            // and their entries count up by one from the GRAD's entry. The
            // next bag's GRAD continues the count, because an empty bag has
            // no entries.
            wire                   pop_update = sched_row_pop[q] && head_meta[RM_UPD_BIT];
            wire                   pop_grad = pop_update && (head_kind == KIND_GRAD);
            wire                   pop_position = pop_update && ((head_kind == KIND_UPD) || (head_kind == KIND_ZERO));
            wire [IDX_ENTRY_W-1:0] pop_entry = head_meta[RM_ENTRY_LSB+:IDX_ENTRY_W];
            reg                    grad_open;
            reg  [BAG_W-1:0]       grad_bag;
            reg                    entry_known;
            reg  [IDX_ENTRY_W-1:0] entry_next;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    grad_open <= 1'b0;
                    grad_bag <= {BAG_W{1'b0}};
                    entry_known <= 1'b0;
                    entry_next <= {IDX_ENTRY_W{1'b0}};
                end else if (sched_row_pop[q] && (pop_kind == KIND_END)) begin
                    grad_open <= 1'b0;
                    entry_known <= 1'b0;
                end else if (pop_grad) begin
                    grad_open <= 1'b1;
                    grad_bag <= head_meta[RM_BAG_LSB+:BAG_W];
                    entry_known <= 1'b1;
                    entry_next <= pop_entry;
                end else if (pop_position) begin
                    grad_open <= !head_meta[RM_LAST_BIT];
                    entry_next <= pop_entry + 1'b1;
                end
            end

            property p_grad_first;
                @(posedge clk) disable iff (!rst_n)
                pop_position |-> grad_open && (head_meta[RM_BAG_LSB+:BAG_W] == grad_bag) &&
                                 (pop_entry == entry_next);
            endproperty
            a_grad_first: assert property (p_grad_first);

            property p_grad_once;
                @(posedge clk) disable iff (!rst_n)
                pop_grad |-> !grad_open && (!entry_known || (pop_entry == entry_next));
            endproperty
            a_grad_once: assert property (p_grad_once);
        end
    endgenerate

endmodule

bind emp_idx emp_idx_chk u_emp_idx_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dfetch_job_valid  (dfetch_job_valid),
    .idx_job_ready     (idx_job_ready),
    .sched_idx_room    (sched_idx_room),
    .idx_rd_valid      (idx_rd_valid),
    .sched_idx_rd_ready(sched_idx_rd_ready),
    .idx_rd_queue      (idx_rd_queue),
    .idx_rd_domain     (idx_rd_domain),
    .idx_rd_addr       (idx_rd_addr),
    .idx_rd_beats      (idx_rd_beats),
    .idx_rd_sline      (idx_rd_sline),
    .rdq_stage_valid   (rdq_stage_valid),
    .rdq_stage_line    (rdq_stage_line),
    .idx_row_valid     (idx_row_valid),
    .idx_row_meta      (idx_row_meta),
    .idx_row_addr      (idx_row_addr),
    .idx_row_split     (idx_row_split),
    .sched_row_pop     (sched_row_pop),
    .abort_s1          (abort_s1),
    .pending_flat      (u_fetch.pending)
);

// Walker state checks, bound into every emp_idx_walk.
module emp_idx_walk_chk (
    clk,
    rst_n,
    loading,
    load_valid
);

    input logic clk;
    input logic rst_n;
    input logic loading;
    input logic load_valid;

    // The walker acts on the record without testing load_valid
    property p_load_record;
        @(posedge clk) disable iff (!rst_n)
        loading |-> load_valid;
    endproperty
    a_load_record: assert property (p_load_record);

endmodule

bind emp_idx_walk emp_idx_walk_chk u_emp_idx_walk_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .loading   (state == W_LOAD),
    .load_valid(load_valid)
);

// Line address checks, bound into emp_idx_fill. A shadow keeps the address of
// every staging line as it was offered, and every read must return it.
module emp_idx_fill_chk (
    clk,
    rst_n,
    alloc_valid,
    alloc_queue,
    alloc_pos,
    alloc_count,
    alloc_line,
    pick_read,
    pick_line,
    addr_raddr,
    addr_we,
    addr_waddr,
    s2_valid,
    s2_line_addr
);

`include "emp_defs.vh"

    localparam LADDR_W = ADDR_W - LINE_OFS_W;

    input logic                   clk;
    input logic                   rst_n;
    input logic                   alloc_valid;
    input logic [QUEUE_W-1:0]     alloc_queue;
    input logic [3:0]             alloc_pos;
    input logic [CTL_BEATS_W-1:0] alloc_count;
    input logic [LADDR_W-1:0]     alloc_line;
    input logic                   pick_read;
    input logic [STAGE_ID_W-1:0]  pick_line;
    input logic [STAGE_ID_W-1:0]  addr_raddr;
    input logic                   addr_we;
    input logic [STAGE_ID_W-1:0]  addr_waddr;
    input logic                   s2_valid;
    input logic [LADDR_W-1:0]     s2_line_addr;

    logic [LADDR_W-1:0] shadow[STAGE_LINES];
    logic [LADDR_W-1:0] expect_s1;
    logic [LADDR_W-1:0] expect_s2;

    always_ff @(posedge clk) begin
        if (alloc_valid) begin
            for (int k = 0; k < int'(alloc_count); k++) begin
                shadow[{alloc_queue, alloc_pos + 4'(k)}] <= alloc_line + LADDR_W'(k);
            end
        end
        if (pick_read) begin
            expect_s1 <= shadow[pick_line];
        end
        expect_s2 <= expect_s1;
    end

    // A piece's word is never read in the cycle it is written
    property p_addr_ready;
        @(posedge clk) disable iff (!rst_n)
        pick_read && addr_we |-> (addr_raddr != addr_waddr);
    endproperty
    a_addr_ready: assert property (p_addr_ready);

    // Pieces stay inside a 256-byte block
    property p_piece_block;
        @(posedge clk) disable iff (!rst_n)
        alloc_valid |-> ({1'b0, alloc_line[1:0]} + alloc_count <= 3'd4);
    endproperty
    a_piece_block: assert property (p_piece_block);

    property p_line_addr;
        @(posedge clk) disable iff (!rst_n)
        s2_valid |-> (s2_line_addr == expect_s2);
    endproperty
    a_line_addr: assert property (p_line_addr);

endmodule

bind emp_idx_fill emp_idx_fill_chk u_emp_idx_fill_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_valid (alloc_valid),
    .alloc_queue (alloc_queue),
    .alloc_pos   (alloc_pos),
    .alloc_count (alloc_count),
    .alloc_line  (alloc_line),
    .pick_read   (pick_read),
    .pick_line   (pick_line),
    .addr_raddr  ({pick_queue, pick_tail_pos}),
    .addr_we     (addr_we),
    .addr_waddr  (addr_waddr),
    .s2_valid    (s2_valid),
    .s2_line_addr(s2_line_addr)
);
