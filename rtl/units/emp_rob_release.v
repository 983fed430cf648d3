// Release side of the reorder buffer. Each domain keeps its rows in a list in
// grant order, and we pick, round robin, the head row of a domain whose lines
// have all arrived and whose output has room: the domain's bag room for a
// gather, the queue's row room for an update row. A picked row is sent, turned
// into a FAULT or dropped, one line per cycle, and every line it leaves frees.
module emp_rob_release (
    clk,
    rst_n,
    alloc_done,
    alloc_domain,
    alloc_row_line,
    meta_wdata,
    arrived,
    row_err,
    wr_d_room,
    walk_line,
    walk_next_line,
    data_re,
    data_raddr,
    data_rdata,
    free_push,
    free_push_line,
    sel_fire,
    sel_domain,
    sel_line,
    rob_line_free_valid,
    rob_line_free_domain,
    rob_stop_valid,
    rob_stop_jslot,
    rob_bag_valid,
    rob_bag_domain,
    rob_bag_jslot,
    rob_bag_dim,
    rob_line_valid,
    deq_line_ready,
    rob_line_data,
    rob_line_meta,
    rob_line_first,
    rob_line_last,
    rob_line_sb,
    rob_ent_free_valid,
    rob_ent_free_idx,
    wr_q_uroom,
    rob_urow_valid,
    rob_urow_jslot
);

    `include "emp_defs.vh"

    // Release actions
    localparam ACT_W = 2;
    localparam ACT_SEND = 2'd0;
    localparam ACT_MARK = 2'd1;
    localparam ACT_DROP = 2'd2;

    localparam SB_CNT_W = 2;
    localparam META_RAM_W = RM_W + SB_CNT_W + 2 * LINE_ID_W;
    localparam HEAD_W = 2 + QUEUE_W;
    localparam LINK_W = HEAD_W + LINE_ID_W;

    localparam ROWQ_DEPTH = 3;
    localparam ROWQ_CNT_W = 2;
    localparam ROWQ_W = DOMAIN_W + LINE_ID_W + RM_W + ACT_W + ROW_LINES_W + SB_CNT_W + 2 * LINE_ID_W;
    localparam OUTQ_DEPTH = 4;
    localparam OUTQ_CNT_W = 3;
    localparam OUTQ_W = LINE_BITS + RM_W + 3;

    input wire clk;
    input wire rst_n;
    input wire alloc_done;
    input wire [DOMAIN_W-1:0] alloc_domain;
    input wire [LINE_ID_W-1:0] alloc_row_line;
    input wire [META_RAM_W-1:0] meta_wdata;
    input wire [ROB_LINES-1:0] arrived;
    input wire [ROB_LINES-1:0] row_err;
    input wire [NUM_DOMAINS-1:0] wr_d_room;
    output wire [LINE_ID_W-1:0] walk_line;
    input wire [LINE_ID_W-1:0] walk_next_line;
    output wire data_re;
    output wire [LINE_ID_W-1:0] data_raddr;
    input wire [LINE_BITS-1:0] data_rdata;
    output wire free_push;
    output wire [LINE_ID_W-1:0] free_push_line;
    output wire sel_fire;
    output wire [DOMAIN_W-1:0] sel_domain;
    output wire [LINE_ID_W-1:0] sel_line;
    output reg rob_line_free_valid;
    output reg [DOMAIN_W-1:0] rob_line_free_domain;
    output reg rob_stop_valid;
    output reg [JSLOT_W-1:0] rob_stop_jslot;
    output wire rob_bag_valid;
    output wire [DOMAIN_W-1:0] rob_bag_domain;
    output wire [JSLOT_W-1:0] rob_bag_jslot;
    output wire [DIM_W-1:0] rob_bag_dim;
    output wire rob_line_valid;
    input wire deq_line_ready;
    output wire [LINE_BITS-1:0] rob_line_data;
    output wire [RM_W-1:0] rob_line_meta;
    output wire rob_line_first;
    output wire rob_line_last;
    output wire rob_line_sb;
    output reg rob_ent_free_valid;
    output reg [ENT_W-1:0] rob_ent_free_idx;
    input wire [NUM_QUEUES-1:0] wr_q_uroom;
    output wire rob_urow_valid;
    output wire [JSLOT_W-1:0] rob_urow_jslot;

    genvar g;

    // Per-domain row lists

    reg  [NUM_DOMAINS*LINE_ID_W-1:0] list_head;
    reg  [NUM_DOMAINS*LINE_ID_W-1:0] list_tail;
    reg  [NUM_DOMAINS-1:0]           list_valid;
    reg  [NUM_DOMAINS-1:0]           list_wait;
    reg  [NUM_DOMAINS-1:0]           list_advance;

    // What the head row waits on: an item of an update job never waits for
    // bag room, and a UPD waits for row room of its queue
    reg  [NUM_DOMAINS-1:0]           head_upd;
    reg  [NUM_DOMAINS-1:0]           head_urow;
    reg  [NUM_DOMAINS*QUEUE_W-1:0]   head_queue;

    wire [NUM_DOMAINS-1:0]           dom_room;
    wire [NUM_DOMAINS-1:0]           dom_ready;
    wire [NUM_DOMAINS-1:0]           dom_grant;
    wire                             dom_any;
    wire [LINE_ID_W-1:0]             head_next;
    wire [HEAD_W-1:0]                head_next_info;

    // The same for the item being appended
    wire [RM_W-1:0]                  append_meta = meta_wdata[RM_W-1:0];
    wire [HEAD_W-1:0]                append_info = {
        append_meta[RM_UPD_BIT],
        append_meta[RM_KIND_LSB +: KIND_W] == KIND_UPD,
        append_meta[RM_JSLOT_LSB + JSEQ_W +: QUEUE_W]
    };

    // A domain sits out the cycle after its pick. Its next head comes out of
    // the row link RAM in that cycle, and the gap keeps the bags it starts
    // within the margin that emp_wr holds for the lag of wr_d_room.
    generate
        for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_ready
            assign dom_room[g]  = head_upd[g] ? (!head_urow[g] || wr_q_uroom[head_queue[g*QUEUE_W +: QUEUE_W]]) :
                                                wr_d_room[g];
            assign dom_ready[g] = list_valid[g] && !list_wait[g] && dom_room[g] &&
                                  arrived[list_head[g*LINE_ID_W +: LINE_ID_W]];
        end
    endgenerate

    // Grant to domain and head line, an OR over the one-hot grant
    wire [DOMAIN_W-1:0]              sel_domain_or [0:NUM_DOMAINS];
    wire [LINE_ID_W-1:0]             sel_line_or [0:NUM_DOMAINS];

    assign sel_domain_or[0] = {DOMAIN_W{1'b0}};
    assign sel_line_or[0]   = {LINE_ID_W{1'b0}};

    generate
        for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_select
            localparam [DOMAIN_W-1:0] DOMAIN = g;

            assign sel_domain_or[g+1] = sel_domain_or[g] | ({DOMAIN_W{dom_grant[g]}} & DOMAIN);
            assign sel_line_or[g+1]   = sel_line_or[g] |
                                        ({LINE_ID_W{dom_grant[g]}} & list_head[g*LINE_ID_W +: LINE_ID_W]);
        end
    endgenerate

    assign sel_domain = sel_domain_or[NUM_DOMAINS];
    assign sel_line   = sel_line_or[NUM_DOMAINS];

    wire [LINE_ID_W-1:0]             append_tail = list_tail[alloc_domain*LINE_ID_W +: LINE_ID_W];
    wire                             append_single = (list_head[alloc_domain*LINE_ID_W +: LINE_ID_W] == append_tail);
    wire                             append_link = alloc_done && list_valid[alloc_domain] &&
                                                   !(sel_fire && dom_grant[alloc_domain] && append_single);

    emp_ram_1r1w #(
        .WIDTH (LINK_W),
        .DEPTH (ROB_LINES),
        .ADDR_W(LINE_ID_W)
    ) u_row_link_ram (
        .clk  (clk),
        .re   (sel_fire),
        .raddr(sel_line),
        .rdata({head_next_info, head_next}),
        .we   (append_link),
        .waddr(append_tail),
        .wdata({append_info, alloc_row_line})
    );

    generate
        for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_list
            localparam [DOMAIN_W-1:0] DOMAIN = g;

            wire [LINE_ID_W-1:0] head = list_head[g*LINE_ID_W +: LINE_ID_W];
            wire [LINE_ID_W-1:0] tail = list_tail[g*LINE_ID_W +: LINE_ID_W];
            wire                 picked = sel_fire && dom_grant[g];
            wire                 appended = alloc_done && (alloc_domain == DOMAIN);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    list_head[g*LINE_ID_W +: LINE_ID_W] <= {LINE_ID_W{1'b0}};
                    list_tail[g*LINE_ID_W +: LINE_ID_W] <= {LINE_ID_W{1'b0}};
                    list_valid[g]   <= 1'b0;
                    list_wait[g]    <= 1'b0;
                    list_advance[g] <= 1'b0;
                    {head_upd[g], head_urow[g], head_queue[g*QUEUE_W +: QUEUE_W]} <= {HEAD_W{1'b0}};
                end else begin
                    list_wait[g]    <= picked;
                    list_advance[g] <= picked && (head != tail);
                    if (picked) begin
                        if (head == tail) begin
                            list_head[g*LINE_ID_W +: LINE_ID_W] <= alloc_row_line;
                            list_valid[g] <= appended;
                            {head_upd[g], head_urow[g], head_queue[g*QUEUE_W +: QUEUE_W]} <= append_info;
                        end
                    end else if (list_advance[g]) begin
                        list_head[g*LINE_ID_W+:LINE_ID_W] <= head_next;
                        {head_upd[g], head_urow[g], head_queue[g*QUEUE_W +: QUEUE_W]} <= head_next_info;
                    end else if (appended && !list_valid[g]) begin
                        list_head[g*LINE_ID_W +: LINE_ID_W] <= alloc_row_line;
                        list_valid[g] <= 1'b1;
                        {head_upd[g], head_urow[g], head_queue[g*QUEUE_W +: QUEUE_W]} <= append_info;
                    end
                    if (appended) begin
                        list_tail[g*LINE_ID_W+:LINE_ID_W] <= alloc_row_line;
                    end
                end
            end
        end
    endgenerate

    // Pick a ready domain and read its head meta

    wire [ROWQ_CNT_W-1:0]            rowq_count;
    reg                              pick_valid_s1;
    reg  [DOMAIN_W-1:0]              pick_domain_s1;
    reg  [LINE_ID_W-1:0]             pick_line_s1;
    reg                              pick_err_s1;
    wire [META_RAM_W-1:0]            meta_rdata;

    wire                             rowq_room = ({1'b0, rowq_count} + {{ROWQ_CNT_W{1'b0}}, pick_valid_s1}) <
                                                 ROWQ_DEPTH[ROWQ_CNT_W:0];

    emp_rr_arb #(
        .N(NUM_DOMAINS)
    ) u_release_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (dom_ready),
        .advance(sel_fire),
        .grant  (dom_grant),
        .any    (dom_any)
    );

    assign sel_fire = dom_any && rowq_room;

    emp_ram_1r1w #(
        .WIDTH (META_RAM_W),
        .DEPTH (ROB_LINES),
        .ADDR_W(LINE_ID_W)
    ) u_meta_ram (
        .clk  (clk),
        .re   (sel_fire),
        .raddr(sel_line),
        .rdata(meta_rdata),
        .we   (alloc_done),
        .waddr(alloc_row_line),
        .wdata(meta_wdata)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pick_valid_s1 <= 1'b0;
        end else begin
            pick_valid_s1 <= sel_fire;
        end
    end

    always @(posedge clk) begin
        if (sel_fire) begin
            pick_domain_s1 <= sel_domain;
            pick_line_s1   <= sel_line;
            pick_err_s1    <= row_err[sel_line];
        end
    end

    // Send, fault or drop

    reg  [NUM_JSLOTS-1:0]            cancelled;

    wire [RM_W-1:0]                  pick_meta = meta_rdata[RM_W-1:0];
    wire [SB_CNT_W-1:0]              pick_sb_cnt = meta_rdata[RM_W +: SB_CNT_W];
    wire [LINE_ID_W-1:0]             pick_sb0 = meta_rdata[RM_W+SB_CNT_W +: LINE_ID_W];
    wire [LINE_ID_W-1:0]             pick_sb1 = meta_rdata[RM_W+SB_CNT_W+LINE_ID_W +: LINE_ID_W];
    wire [KIND_W-1:0]                pick_kind = pick_meta[RM_KIND_LSB +: KIND_W];
    wire [JSLOT_W-1:0]               pick_jslot = pick_meta[RM_JSLOT_LSB +: JSLOT_W];
    wire                             pick_upd = pick_meta[RM_UPD_BIT];
    wire                             pick_urow = (pick_kind == KIND_UPD);
    wire                             pick_is_row = (pick_kind == KIND_ROW) || (pick_kind == KIND_GRAD) || pick_urow;
    wire                             pick_drop = cancelled[pick_jslot] && (pick_kind != KIND_END);
    wire                             pick_fault_row = !pick_drop && pick_is_row && pick_err_s1;
    wire                             pick_send_row = !pick_drop && pick_is_row && !pick_err_s1;
    wire                             pick_cancel = !pick_drop && ((pick_kind == KIND_FAULT) || pick_fault_row);
    wire [ACT_W-1:0]                 pick_act = pick_drop ? ACT_DROP : (pick_send_row ? ACT_SEND : ACT_MARK);
    wire [ROW_LINES_W-1:0]           pick_lines = pick_is_row ? pick_meta[RM_NLINES_LSB +: ROW_LINES_W] :
                                                                {{(ROW_LINES_W-1){1'b0}}, 1'b1};

    // Bag starts for emp_wr
    // A ROW that leaves as a FAULT still counts as its bag's start.
    wire                             pick_first = pick_meta[RM_FIRST_BIT] &&
                                                  (pick_meta[RM_PART_LSB +: 2] == 2'd0);
    wire                             pick_bag = !pick_upd && ((pick_kind == KIND_EMPTY) ||
                                                (((pick_kind == KIND_ROW) || (pick_kind == KIND_ZERO)) && pick_first));

    assign rob_bag_valid  = pick_valid_s1 && !pick_drop && pick_bag;
    assign rob_bag_domain = pick_domain_s1;
    assign rob_bag_jslot  = pick_jslot;
    assign rob_bag_dim    = pick_meta[RM_DIM_LSB +: DIM_W];

    // Update rows for emp_wr, with the same timing as the bag starts
    assign rob_urow_valid = pick_valid_s1 && pick_send_row && pick_urow;
    assign rob_urow_jslot = pick_jslot;

    // An error row leaves as a FAULT with its address already in detail
    reg [RM_W-1:0] pick_out_meta;

    always @(*) begin
        pick_out_meta = pick_meta;
        if (pick_fault_row) begin
            pick_out_meta[RM_KIND_LSB +: KIND_W] = KIND_FAULT;
            pick_out_meta[RM_CODE_LSB +: CODE_W] = (pick_kind == KIND_GRAD) ? CODE_ARRAY_READ : CODE_ROW_READ;
        end
    end

    // A UPD that is dropped or faulted is never written, so its update table
    // entry is given back here rather than by emp_wr
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rob_ent_free_valid <= 1'b0;
            rob_ent_free_idx   <= {ENT_W{1'b0}};
        end else begin
            rob_ent_free_valid <= pick_valid_s1 && pick_urow && (pick_drop || pick_err_s1);
            if (pick_valid_s1) begin
                rob_ent_free_idx <= pick_meta[RM_ENT_LSB+:ENT_W];
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cancelled      <= {NUM_JSLOTS{1'b0}};
            rob_stop_valid <= 1'b0;
            rob_stop_jslot <= {JSLOT_W{1'b0}};
        end else begin
            rob_stop_valid <= pick_valid_s1 && pick_cancel;
            if (pick_valid_s1) begin
                rob_stop_jslot <= pick_jslot;
                if (pick_cancel) begin
                    cancelled[pick_jslot] <= 1'b1;
                end else if (pick_kind == KIND_END) begin
                    cancelled[pick_jslot] <= 1'b0;
                end
            end
        end
    end

    wire                             rowq_valid;
    wire                             rowq_pop;
    wire                             rowq_in_ready;
    wire [ROWQ_W-1:0]                rowq_out;

    emp_fifo #(
        .WIDTH(ROWQ_W),
        .DEPTH(ROWQ_DEPTH),
        .CNT_W(ROWQ_CNT_W)
    ) u_rowq (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(pick_valid_s1),
        .in_ready(rowq_in_ready),
        .in_data({
            pick_domain_s1,
            pick_line_s1,
            pick_out_meta,
            pick_act,
            pick_lines,
            pick_send_row ? pick_sb_cnt : 2'd0,
            pick_sb0,
            pick_sb1
        }),
        .out_valid(rowq_valid),
        .out_ready(rowq_pop),
        .out_data(rowq_out),
        .count(rowq_count)
    );

    // Walk the row one line per cycle

    wire [DOMAIN_W-1:0]              head_domain;
    wire [LINE_ID_W-1:0]             head_line;
    wire [RM_W-1:0]                  head_meta;
    wire [ACT_W-1:0]                 head_act;
    wire [ROW_LINES_W-1:0]           head_lines;
    wire [SB_CNT_W-1:0]              head_sb_cnt;
    wire [LINE_ID_W-1:0]             head_sb0;
    wire [LINE_ID_W-1:0]             head_sb1;

    assign {head_domain, head_line, head_meta, head_act, head_lines, head_sb_cnt, head_sb0, head_sb1} = rowq_out;

    reg  [SB_CNT_W-1:0]              walk_sb;
    reg  [ROW_LINES_W-1:0]           walk_index;

    wire [OUTQ_CNT_W-1:0]            outq_count;
    reg                              read_valid_s1;
    reg  [RM_W-1:0]                  read_meta_s1;
    reg                              read_first_s1;
    reg                              read_last_s1;
    reg                              read_sb_s1;

    wire                             step_sb = (walk_sb != head_sb_cnt);
    wire                             step_row_first = (walk_index == {ROW_LINES_W{1'b0}});
    wire [LINE_ID_W-1:0]             step_line = step_sb ? ((walk_sb == 2'd0) ? head_sb0 : head_sb1) :
                                                 (step_row_first ? head_line : walk_next_line);
    wire                             step_final = !step_sb && (walk_index == head_lines - 1'b1);
    wire                             step_send = step_sb || (head_act == ACT_SEND) ||
                                                 ((head_act == ACT_MARK) && step_row_first);
    wire                             out_room = ({1'b0, outq_count} + {{OUTQ_CNT_W{1'b0}}, read_valid_s1}) <
                                                OUTQ_DEPTH[OUTQ_CNT_W:0];
    wire                             step_go = rowq_valid && (!step_send || out_room);

    assign rowq_pop       = step_go && step_final;
    assign free_push      = step_go && !step_sb;
    assign free_push_line = step_line;
    assign walk_line      = step_line;
    assign data_re        = step_go && step_send;
    assign data_raddr     = step_line;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            walk_sb       <= {SB_CNT_W{1'b0}};
            walk_index    <= {ROW_LINES_W{1'b0}};
            read_valid_s1 <= 1'b0;
        end else begin
            read_valid_s1 <= data_re;
            if (step_go) begin
                if (step_final) begin
                    walk_sb    <= {SB_CNT_W{1'b0}};
                    walk_index <= {ROW_LINES_W{1'b0}};
                end else if (step_sb) begin
                    walk_sb <= walk_sb + 1'b1;
                end else begin
                    walk_index <= walk_index + 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (data_re) begin
            read_meta_s1  <= head_meta;
            read_first_s1 <= !step_sb && step_row_first;
            read_last_s1  <= !step_sb && ((head_act == ACT_MARK) || step_final);
            read_sb_s1    <= step_sb;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rob_line_free_valid  <= 1'b0;
            rob_line_free_domain <= {DOMAIN_W{1'b0}};
        end else begin
            rob_line_free_valid <= free_push;
            if (free_push) begin
                rob_line_free_domain <= head_domain;
            end
        end
    end

    // Output queue, filled from the RAM read one cycle later
    wire                             outq_in_ready;
    wire [OUTQ_W-1:0]                outq_out;

    emp_fifo #(
        .WIDTH(OUTQ_W),
        .DEPTH(OUTQ_DEPTH),
        .CNT_W(OUTQ_CNT_W)
    ) u_outq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (read_valid_s1),
        .in_ready (outq_in_ready),
        .in_data  ({data_rdata, read_meta_s1, read_first_s1, read_last_s1, read_sb_s1}),
        .out_valid(rob_line_valid),
        .out_ready(deq_line_ready),
        .out_data (outq_out),
        .count    (outq_count)
    );

    assign {rob_line_data, rob_line_meta, rob_line_first, rob_line_last, rob_line_sb} = outq_out;

endmodule
