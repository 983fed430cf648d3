// Reorder buffer. Granted items take their lines from a free list one per
// cycle and join their domain's row list in grant order, and a ROW then sends
// one or two bursts whose beats land along the row's own line chain. We
// release the head row of any domain whose lines have all arrived, round robin
// between domains, one line per cycle. A row with an error beat leaves as a
// FAULT, and after a FAULT the job slot's items are dropped up to its END.
module emp_rob (
    clk,
    rst_n,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_addr,
    sched_row_split,
    rob_burst_valid,
    rdq_burst_ready,
    rob_burst_domain,
    rob_burst_addr,
    rob_burst_beats,
    rdq_burst_tag,
    rdq_r_data,
    rdq_r_err,
    rdq_rob_valid,
    rdq_rob_tag,
    rdq_rob_last,
    rob_line_free_valid,
    rob_line_free_domain,
    rob_stop_valid,
    rob_stop_jslot,
    rob_line_valid,
    deq_line_ready,
    rob_line_data,
    rob_line_meta,
    rob_line_first,
    rob_line_last,
    rob_line_sb
);

`include "emp_defs.vh"

    input  wire                     clk;
    input  wire                     rst_n;
    input  wire                     sched_row_valid;
    output wire                     rob_row_ready;
    input  wire [RM_W-1:0]          sched_row_meta;
    input  wire [ADDR_W-1:0]        sched_row_addr;
    input  wire [ROW_LINES_W-1:0]   sched_row_split;
    output wire                     rob_burst_valid;
    input  wire                     rdq_burst_ready;
    output wire [DOMAIN_W-1:0]      rob_burst_domain;
    output wire [ADDR_W-1:0]        rob_burst_addr;
    output wire [BURST_BEATS_W-1:0] rob_burst_beats;
    input  wire [TAG_W-1:0]         rdq_burst_tag;
    input  wire [LINE_BITS-1:0]     rdq_r_data;
    input  wire                     rdq_r_err;
    input  wire                     rdq_rob_valid;
    input  wire [TAG_W-1:0]         rdq_rob_tag;
    input  wire                     rdq_rob_last;
    output reg                      rob_line_free_valid;
    output reg  [DOMAIN_W-1:0]      rob_line_free_domain;
    output reg                      rob_stop_valid;
    output reg  [JSLOT_W-1:0]       rob_stop_jslot;
    output wire                     rob_line_valid;
    input  wire                     deq_line_ready;
    output wire [LINE_BITS-1:0]     rob_line_data;
    output wire [RM_W-1:0]          rob_line_meta;
    output wire                     rob_line_first;
    output wire                     rob_line_last;
    output wire                     rob_line_sb;

    // Release actions
    localparam ACT_W        = 2;
    localparam ACT_SEND     = 2'd0;
    localparam ACT_MARK     = 2'd1;
    localparam ACT_DROP     = 2'd2;

    localparam SB_CNT_W     = 2;
    localparam LADDR_W      = ADDR_W - LINE_OFS_W;
    localparam SB_OFS_W     = DIM_W + 1;
    localparam META_RAM_W   = RM_W + SB_CNT_W + 2 * LINE_ID_W;
    localparam SB_ONE_LINE_MAX = LINE_BYTES - 2 * FP_W / 8;

    localparam BURSTQ_DEPTH = 4;
    localparam BURSTQ_CNT_W = 3;
    localparam BURSTQ_W     = DOMAIN_W + LADDR_W + BURST_BEATS_W + 2 * LINE_ID_W;
    localparam ROWQ_DEPTH   = 3;
    localparam ROWQ_CNT_W   = 2;
    localparam ROWQ_W       = DOMAIN_W + LINE_ID_W + RM_W + ACT_W + ROW_LINES_W + SB_CNT_W + 2 * LINE_ID_W;
    localparam OUTQ_DEPTH   = 4;
    localparam OUTQ_CNT_W   = 3;
    localparam OUTQ_W       = LINE_BITS + RM_W + 3;

    genvar g;

    // Out of reset one cycle after rst_n rises
    reg running;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
        end else begin
            running <= 1'b1;
        end
    end

    // Per-line state

    reg [ROB_LINES*LINE_ID_W-1:0]   next_line;
    reg [ROB_LINES*LINE_ID_W-1:0]   row_next;
    reg [ROB_LINES*ROW_LINES_W-1:0] pending;
    reg [ROB_LINES-1:0]             arrived;
    reg [ROB_LINES-1:0]             row_err;

    reg [NUM_TAGS*LINE_ID_W-1:0]    tag_line;
    reg [NUM_TAGS*LINE_ID_W-1:0]    tag_row;

    // Free list, linked through next_line

    reg  [LINE_ID_W-1:0]  free_head;
    reg  [LINE_ID_W-1:0]  free_tail;
    reg  [LINE_CNT_W-1:0] free_count;

    wire                  free_pop;
    wire                  free_push;
    wire [LINE_ID_W-1:0]  free_push_line;

    wire [LINE_ID_W-1:0]  free_head_next = next_line[free_head*LINE_ID_W +: LINE_ID_W];
    wire                  free_last_one = (free_count == {{(LINE_CNT_W-1){1'b0}}, 1'b1});
    wire                  free_empty = (free_count == {LINE_CNT_W{1'b0}});
    // No link is written when the pushed line becomes the whole list
    wire                  free_link = free_push && !free_empty && !(free_last_one && free_pop);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            free_head  <= {LINE_ID_W{1'b0}};
            free_tail  <= ROB_LINES[LINE_ID_W-1:0] - 1'b1;
            free_count <= ROB_LINES[LINE_CNT_W-1:0];
        end else begin
            if (free_pop) begin
                free_head <= (free_last_one && free_push) ? free_push_line : free_head_next;
            end else if (free_push && free_empty) begin
                free_head <= free_push_line;
            end
            if (free_push) begin
                free_tail <= free_push_line;
            end
            if (free_push && !free_pop) begin
                free_count <= free_count + 1'b1;
            end else if (free_pop && !free_push) begin
                free_count <= free_count - 1'b1;
            end
        end
    end

    // Allocation

    reg                      alloc_busy;
    reg  [RM_W-1:0]          alloc_meta;
    reg  [LADDR_W-1:0]       alloc_laddr0;
    reg  [LADDR_W-1:0]       alloc_laddr1;
    reg  [ROW_LINES_W-1:0]   alloc_lines;
    reg  [ROW_LINES_W-1:0]   alloc_split;
    reg  [ROW_LINES_W-1:0]   alloc_sb_index;
    reg  [SB_CNT_W-1:0]      alloc_sb_cnt;
    reg                      alloc_is_row;
    reg  [ROW_LINES_W-1:0]   alloc_count;
    reg  [LINE_ID_W-1:0]     alloc_first_line;
    reg  [LINE_ID_W-1:0]     alloc_prev_line;
    reg  [LINE_ID_W-1:0]     alloc_split_line;
    reg  [LINE_ID_W-1:0]     alloc_sb_line;

    wire [BURSTQ_CNT_W-1:0]  burstq_count;

    wire [LINE_ID_W-1:0]     alloc_line = free_head;
    wire [ROW_LINES_W-1:0]   alloc_count_next = alloc_count + 1'b1;
    wire                     alloc_at_first = (alloc_count == {ROW_LINES_W{1'b0}});
    wire                     alloc_step = alloc_busy && !free_empty && (burstq_count != BURSTQ_DEPTH[BURSTQ_CNT_W-1:0]);
    wire                     alloc_done = alloc_step && (alloc_count_next == alloc_lines);
    wire [LINE_ID_W-1:0]     alloc_row_line = alloc_at_first ? alloc_line : alloc_first_line;
    wire [DOMAIN_W-1:0]      alloc_domain = alloc_meta[RM_DOMAIN_LSB +: DOMAIN_W];

    assign rob_row_ready = running && (!alloc_busy || alloc_done);
    assign free_pop = alloc_step;

    wire                     accept = sched_row_valid && rob_row_ready;

    // Item decode at accept
    wire [KIND_W-1:0]        in_kind = sched_row_meta[RM_KIND_LSB +: KIND_W];
    wire                     in_is_row = (in_kind == KIND_ROW);
    wire [ROW_LINES_W-1:0]   in_nlines = sched_row_meta[RM_NLINES_LSB +: ROW_LINES_W];
    wire [DIM_W-1:0]         in_dim = sched_row_meta[RM_DIM_LSB +: DIM_W];
    wire [3:0]               in_skip = sched_row_meta[RM_SKIP_LSB +: 4];
    wire                     in_int8 = in_is_row && (sched_row_meta[RM_FMT_LSB +: FMT_W] == FMT_INT8);
    wire [LADDR_W-1:0]       in_laddr0 = sched_row_addr[ADDR_W-1:LINE_OFS_W];

    // Scale and bias sit right after the dim data bytes
    wire [SB_OFS_W-1:0]      in_sb_ofs = {{(SB_OFS_W-6){1'b0}}, in_skip, 2'b00} + {1'b0, in_dim};
    wire [ROW_LINES_W-1:0]   in_sb_index = {1'b0, in_sb_ofs[SB_OFS_W-1:LINE_OFS_W]};
    wire                     in_sb_two = (in_sb_ofs[LINE_OFS_W-1:0] > SB_ONE_LINE_MAX[LINE_OFS_W-1:0]);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alloc_busy  <= 1'b0;
            alloc_count <= {ROW_LINES_W{1'b0}};
        end else begin
            if (accept) begin
                alloc_busy <= 1'b1;
            end else if (alloc_done) begin
                alloc_busy <= 1'b0;
            end
            if (alloc_done) begin
                alloc_count <= {ROW_LINES_W{1'b0}};
            end else if (alloc_step) begin
                alloc_count <= alloc_count_next;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            alloc_meta     <= sched_row_meta;
            alloc_laddr0   <= in_laddr0;
            alloc_laddr1   <= in_laddr0 + {{(LADDR_W-ROW_LINES_W){1'b0}}, sched_row_split};
            alloc_lines    <= in_is_row ? in_nlines : {{(ROW_LINES_W-1){1'b0}}, 1'b1};
            alloc_split    <= sched_row_split;
            alloc_is_row   <= in_is_row;
            alloc_sb_index <= in_sb_index;
            alloc_sb_cnt   <= !in_int8 ? 2'd0 : (in_sb_two ? 2'd2 : 2'd1);
        end
        if (alloc_step) begin
            alloc_prev_line <= alloc_line;
            if (alloc_at_first) begin
                alloc_first_line <= alloc_line;
            end
            if (alloc_count == alloc_split) begin
                alloc_split_line <= alloc_line;
            end
            if (alloc_count == alloc_sb_index) begin
                alloc_sb_line <= alloc_line;
            end
        end
    end

    // Bursts of a ROW, queued once their lines are linked
    wire                     burst_first = alloc_step && alloc_is_row && (alloc_count_next == alloc_split);
    wire                     burst_second = alloc_done && alloc_is_row && (alloc_split != alloc_lines);
    wire [LINE_ID_W-1:0]     second_line = (alloc_count == alloc_split) ? alloc_line : alloc_split_line;
    wire [BURSTQ_W-1:0]      burstq_in = burst_second ?
        {alloc_domain, alloc_laddr1, alloc_lines - alloc_split, second_line, alloc_row_line} :
        {alloc_domain, alloc_laddr0, alloc_split, alloc_row_line, alloc_row_line};

    wire                     burstq_valid;
    wire [BURSTQ_W-1:0]      burstq_out;
    wire                     burstq_in_ready;

    emp_fifo #(
        .WIDTH (BURSTQ_W),
        .DEPTH (BURSTQ_DEPTH),
        .CNT_W (BURSTQ_CNT_W)
    ) u_burstq (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (burst_first || burst_second),
        .in_ready  (burstq_in_ready),
        .in_data   (burstq_in),
        .out_valid (burstq_valid),
        .out_ready (rdq_burst_ready),
        .out_data  (burstq_out),
        .count     (burstq_count)
    );

    wire [LADDR_W-1:0]       burst_laddr;
    wire [LINE_ID_W-1:0]     burst_line;
    wire [LINE_ID_W-1:0]     burst_row;

    assign {rob_burst_domain, burst_laddr, rob_burst_beats, burst_line, burst_row} = burstq_out;
    assign rob_burst_addr  = {burst_laddr, {LINE_OFS_W{1'b0}}};
    assign rob_burst_valid = burstq_valid;

    wire                     burst_issue = burstq_valid && rdq_burst_ready;

    // Beats

    wire [LINE_ID_W-1:0]     beat_line = tag_line[rdq_rob_tag*LINE_ID_W +: LINE_ID_W];
    wire [LINE_ID_W-1:0]     beat_row = tag_row[rdq_rob_tag*LINE_ID_W +: LINE_ID_W];
    wire [LINE_ID_W-1:0]     beat_line_next = next_line[beat_line*LINE_ID_W +: LINE_ID_W];

    // A new burst on a tag overrides the advance of its previous burst
    always @(posedge clk) begin : b_tags
        integer i;

        for (i = 0; i < NUM_TAGS; i = i + 1) begin
            if (burst_issue && (rdq_burst_tag == i[TAG_W-1:0])) begin
                tag_line[i*LINE_ID_W +: LINE_ID_W] <= burst_line;
                tag_row[i*LINE_ID_W +: LINE_ID_W]  <= burst_row;
            end else if (rdq_rob_valid && !rdq_rob_last && (rdq_rob_tag == i[TAG_W-1:0])) begin
                tag_line[i*LINE_ID_W +: LINE_ID_W] <= beat_line_next;
            end
        end
    end

    // Arrival count and error flag, kept at the row's first line
    always @(posedge clk) begin : b_pending
        integer i;

        for (i = 0; i < ROB_LINES; i = i + 1) begin
            if (alloc_step && alloc_at_first && (alloc_line == i[LINE_ID_W-1:0])) begin
                pending[i*ROW_LINES_W +: ROW_LINES_W] <= alloc_is_row ? alloc_lines : {ROW_LINES_W{1'b0}};
                row_err[i] <= 1'b0;
            end else if (rdq_rob_valid && (beat_row == i[LINE_ID_W-1:0])) begin
                pending[i*ROW_LINES_W +: ROW_LINES_W] <= pending[i*ROW_LINES_W +: ROW_LINES_W] - 1'b1;
                row_err[i] <= row_err[i] || rdq_r_err;
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin : b_arrived
        integer i;

        if (!rst_n) begin
            arrived <= {ROB_LINES{1'b0}};
        end else begin
            for (i = 0; i < ROB_LINES; i = i + 1) begin
                if (alloc_step && alloc_at_first && (alloc_line == i[LINE_ID_W-1:0])) begin
                    arrived[i] <= !alloc_is_row;
                end else if (rdq_rob_valid && (beat_row == i[LINE_ID_W-1:0])) begin
                    arrived[i] <= (pending[i*ROW_LINES_W +: ROW_LINES_W] == {{(ROW_LINES_W-1){1'b0}}, 1'b1});
                end
            end
        end
    end

    // Row chains and the free chain
    always @(posedge clk or negedge rst_n) begin : b_links
        integer i;

        if (!rst_n) begin
            for (i = 0; i < ROB_LINES; i = i + 1) begin
                next_line[i*LINE_ID_W +: LINE_ID_W] <= i[LINE_ID_W-1:0] + 1'b1;
            end
        end else begin
            for (i = 0; i < ROB_LINES; i = i + 1) begin
                if (alloc_step && !alloc_at_first && (alloc_prev_line == i[LINE_ID_W-1:0])) begin
                    next_line[i*LINE_ID_W +: LINE_ID_W] <= alloc_line;
                end else if (free_link && (free_tail == i[LINE_ID_W-1:0])) begin
                    next_line[i*LINE_ID_W +: LINE_ID_W] <= free_push_line;
                end
            end
        end
    end

    // Data and meta RAMs
    wire                     data_re;
    wire [LINE_ID_W-1:0]     data_raddr;
    wire [LINE_BITS-1:0]     data_rdata;
    wire                     meta_re;
    wire [LINE_ID_W-1:0]     meta_raddr;
    wire [META_RAM_W-1:0]    meta_rdata;
    wire [LINE_ID_W-1:0]     sb_first_line = (alloc_count == alloc_sb_index) ? alloc_line : alloc_sb_line;

    emp_ram_1r1w #(
        .WIDTH  (LINE_BITS),
        .DEPTH  (ROB_LINES),
        .ADDR_W (LINE_ID_W)
    ) u_data_ram (
        .clk   (clk),
        .re    (data_re),
        .raddr (data_raddr),
        .rdata (data_rdata),
        .we    (rdq_rob_valid),
        .waddr (beat_line),
        .wdata (rdq_r_data)
    );

    emp_ram_1r1w #(
        .WIDTH  (META_RAM_W),
        .DEPTH  (ROB_LINES),
        .ADDR_W (LINE_ID_W)
    ) u_meta_ram (
        .clk   (clk),
        .re    (meta_re),
        .raddr (meta_raddr),
        .rdata (meta_rdata),
        .we    (alloc_done),
        .waddr (alloc_row_line),
        .wdata ({alloc_line, sb_first_line, alloc_sb_cnt, alloc_meta})
    );

    // Per-domain row lists

    reg  [NUM_DOMAINS*LINE_ID_W-1:0] list_head;
    reg  [NUM_DOMAINS*LINE_ID_W-1:0] list_tail;
    reg  [NUM_DOMAINS-1:0]           list_valid;

    wire [NUM_DOMAINS-1:0]           dom_ready;
    wire [NUM_DOMAINS-1:0]           dom_grant;
    wire                             dom_any;
    wire                             sel_fire;
    reg  [DOMAIN_W-1:0]              sel_domain;
    reg  [LINE_ID_W-1:0]             sel_line;

    generate
        for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_ready
            assign dom_ready[g] = list_valid[g] && arrived[list_head[g*LINE_ID_W +: LINE_ID_W]];
        end
    endgenerate

    always @(*) begin : b_select
        integer i;

        sel_domain = {DOMAIN_W{1'b0}};
        sel_line   = {LINE_ID_W{1'b0}};
        for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
            if (dom_grant[i]) begin
                sel_domain = sel_domain | i[DOMAIN_W-1:0];
                sel_line   = sel_line | list_head[i*LINE_ID_W +: LINE_ID_W];
            end
        end
    end

    wire [LINE_ID_W-1:0]             sel_row_next = row_next[sel_line*LINE_ID_W +: LINE_ID_W];
    wire [LINE_ID_W-1:0]             append_tail = list_tail[alloc_domain*LINE_ID_W +: LINE_ID_W];
    wire                             append_single = (list_head[alloc_domain*LINE_ID_W +: LINE_ID_W] == append_tail);
    wire                             append_link = alloc_done && list_valid[alloc_domain] &&
                                                   !(sel_fire && dom_grant[alloc_domain] && append_single);

    always @(posedge clk or negedge rst_n) begin : b_lists
        integer i;

        if (!rst_n) begin
            list_head  <= {(NUM_DOMAINS*LINE_ID_W){1'b0}};
            list_tail  <= {(NUM_DOMAINS*LINE_ID_W){1'b0}};
            list_valid <= {NUM_DOMAINS{1'b0}};
        end else begin
            for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
                if (sel_fire && dom_grant[i]) begin
                    if (list_head[i*LINE_ID_W +: LINE_ID_W] == list_tail[i*LINE_ID_W +: LINE_ID_W]) begin
                        list_head[i*LINE_ID_W +: LINE_ID_W] <= alloc_row_line;
                        list_valid[i] <= alloc_done && (alloc_domain == i[DOMAIN_W-1:0]);
                    end else begin
                        list_head[i*LINE_ID_W +: LINE_ID_W] <= sel_row_next;
                    end
                end else if (alloc_done && (alloc_domain == i[DOMAIN_W-1:0]) && !list_valid[i]) begin
                    list_head[i*LINE_ID_W +: LINE_ID_W] <= alloc_row_line;
                    list_valid[i] <= 1'b1;
                end
                if (alloc_done && (alloc_domain == i[DOMAIN_W-1:0])) begin
                    list_tail[i*LINE_ID_W +: LINE_ID_W] <= alloc_row_line;
                end
            end
        end
    end

    always @(posedge clk) begin : b_row_links
        integer i;

        for (i = 0; i < ROB_LINES; i = i + 1) begin
            if (append_link && (append_tail == i[LINE_ID_W-1:0])) begin
                row_next[i*LINE_ID_W +: LINE_ID_W] <= alloc_row_line;
            end
        end
    end

    // Pick a ready domain and read its head meta

    wire [ROWQ_CNT_W-1:0]            rowq_count;
    reg                              pick_valid_s1;
    reg  [DOMAIN_W-1:0]              pick_domain_s1;
    reg  [LINE_ID_W-1:0]             pick_line_s1;
    reg                              pick_err_s1;

    wire                             rowq_room = ({1'b0, rowq_count} + {{ROWQ_CNT_W{1'b0}}, pick_valid_s1}) <
                                                 ROWQ_DEPTH[ROWQ_CNT_W:0];

    emp_rr_arb #(
        .N (NUM_DOMAINS)
    ) u_release_arb (
        .clk     (clk),
        .rst_n   (rst_n),
        .req     (dom_ready),
        .advance (sel_fire),
        .grant   (dom_grant),
        .any     (dom_any)
    );

    assign sel_fire   = dom_any && rowq_room;
    assign meta_re    = sel_fire;
    assign meta_raddr = sel_line;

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
    wire                             pick_is_row = (pick_kind == KIND_ROW);
    wire                             pick_drop = cancelled[pick_jslot] && (pick_kind != KIND_END);
    wire                             pick_fault_row = !pick_drop && pick_is_row && pick_err_s1;
    wire                             pick_send_row = !pick_drop && pick_is_row && !pick_err_s1;
    wire                             pick_cancel = !pick_drop && ((pick_kind == KIND_FAULT) || pick_fault_row);
    wire [ACT_W-1:0]                 pick_act = pick_drop ? ACT_DROP : (pick_send_row ? ACT_SEND : ACT_MARK);
    wire [ROW_LINES_W-1:0]           pick_lines = pick_is_row ? pick_meta[RM_NLINES_LSB +: ROW_LINES_W] :
                                                                {{(ROW_LINES_W-1){1'b0}}, 1'b1};

    // An error row leaves as a FAULT with the row address already in detail
    reg  [RM_W-1:0]                  pick_out_meta;

    always @(*) begin
        pick_out_meta = pick_meta;
        if (pick_fault_row) begin
            pick_out_meta[RM_KIND_LSB +: KIND_W] = KIND_FAULT;
            pick_out_meta[RM_CODE_LSB +: CODE_W] = CODE_ROW_READ;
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
        .WIDTH (ROWQ_W),
        .DEPTH (ROWQ_DEPTH),
        .CNT_W (ROWQ_CNT_W)
    ) u_rowq (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (pick_valid_s1),
        .in_ready  (rowq_in_ready),
        .in_data   ({pick_domain_s1, pick_line_s1, pick_out_meta, pick_act, pick_lines,
                     pick_send_row ? pick_sb_cnt : 2'd0, pick_sb0, pick_sb1}),
        .out_valid (rowq_valid),
        .out_ready (rowq_pop),
        .out_data  (rowq_out),
        .count     (rowq_count)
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
    reg  [LINE_ID_W-1:0]             walk_line;

    wire [OUTQ_CNT_W-1:0]            outq_count;
    reg                              read_valid_s1;
    reg  [RM_W-1:0]                  read_meta_s1;
    reg                              read_first_s1;
    reg                              read_last_s1;
    reg                              read_sb_s1;

    wire                             step_sb = (walk_sb != head_sb_cnt);
    wire                             step_row_first = (walk_index == {ROW_LINES_W{1'b0}});
    wire [LINE_ID_W-1:0]             step_line = step_sb ? ((walk_sb == 2'd0) ? head_sb0 : head_sb1) :
                                                 (step_row_first ? head_line : walk_line);
    wire                             step_final = !step_sb && (walk_index == head_lines - 1'b1);
    wire                             step_send = step_sb || (head_act == ACT_SEND) ||
                                                 ((head_act == ACT_MARK) && step_row_first);
    wire                             out_room = ({1'b0, outq_count} + {{OUTQ_CNT_W{1'b0}}, read_valid_s1}) <
                                                OUTQ_DEPTH[OUTQ_CNT_W:0];
    wire                             step_go = rowq_valid && (!step_send || out_room);

    assign rowq_pop       = step_go && step_final;
    assign free_push      = step_go && !step_sb;
    assign free_push_line = step_line;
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
        if (step_go && !step_sb) begin
            walk_line <= next_line[step_line*LINE_ID_W +: LINE_ID_W];
        end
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
        .WIDTH (OUTQ_W),
        .DEPTH (OUTQ_DEPTH),
        .CNT_W (OUTQ_CNT_W)
    ) u_outq (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (read_valid_s1),
        .in_ready  (outq_in_ready),
        .in_data   ({data_rdata, read_meta_s1, read_first_s1, read_last_s1, read_sb_s1}),
        .out_valid (rob_line_valid),
        .out_ready (deq_line_ready),
        .out_data  (outq_out),
        .count     (outq_count)
    );

    assign {rob_line_data, rob_line_meta, rob_line_first, rob_line_last, rob_line_sb} = outq_out;

endmodule
