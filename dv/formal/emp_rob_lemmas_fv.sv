// Invariants that make the emp_rob properties inductive, bound into the unit
// at the reduced size only.
module emp_rob_lemmas_fv (
    clk,
    rst_n,
    held,
    held_count,
    grant_seq,
    leave_seq,
    alloc_seq,
    line_seq,
    init_line,
    free_wr_ptr,
    free_rd_ptr,
    free_ram_count,
    free_head_valid,
    free_head_line,
    free_mem,
    alloc_busy,
    alloc_count,
    alloc_lines,
    alloc_is_row,
    alloc_meta,
    alloc_domain,
    alloc_first_line,
    alloc_prev_line,
    link_mem,
    list_head,
    list_tail,
    list_valid,
    list_wait,
    list_advance,
    head_next,
    row_link_mem,
    meta_mem,
    meta_rdata,
    pick_valid,
    pick_domain,
    pick_line,
    rowq_mem,
    rowq_rd_ptr,
    rowq_wr_ptr,
    rowq_used,
    walk_index,
    walk_next_line,
    head_upd,
    head_urow,
    head_queue,
    head_next_info,
    ent_live,
    pick_fired,
    pick_uroom,
    rob_ent_free_valid,
    rob_ent_free_idx
);

`include "emp_defs.vh"

    localparam SEQ_W      = LINE_ID_W + 1;
    localparam SB_CNT_W   = 2;
    localparam META_RAM_W = RM_W + SB_CNT_W + 2 * LINE_ID_W;
    localparam ROWQ_DEPTH = 3;
    localparam ROWQ_CNT_W = 2;
    localparam ACT_W      = 2;
    localparam HEAD_W     = 2 + QUEUE_W;
    localparam LINK_W     = HEAD_W + LINE_ID_W;
    localparam ROWQ_W     = DOMAIN_W + LINE_ID_W + RM_W + ACT_W + ROW_LINES_W + SB_CNT_W + 2 * LINE_ID_W;

    input logic                     clk;
    input logic                     rst_n;

    // Shadow state of emp_rob_fv
    input logic [ROB_LINES-1:0]     held;
    input logic [LINE_CNT_W:0]      held_count;
    input logic [NUM_DOMAINS-1:0][SEQ_W-1:0] grant_seq;
    input logic [NUM_DOMAINS-1:0][SEQ_W-1:0] leave_seq;
    input logic [SEQ_W-1:0]         alloc_seq;
    input logic [SEQ_W-1:0]         line_seq [ROB_LINES];

    // Free list
    input logic [LINE_CNT_W-1:0]    init_line;
    input logic [LINE_ID_W-1:0]     free_wr_ptr;
    input logic [LINE_ID_W-1:0]     free_rd_ptr;
    input logic [LINE_CNT_W-1:0]    free_ram_count;
    input logic                     free_head_valid;
    input logic [LINE_ID_W-1:0]     free_head_line;
    input logic [LINE_ID_W-1:0]     free_mem [ROB_LINES];

    // Allocation and line links
    input logic                     alloc_busy;
    input logic [ROW_LINES_W-1:0]   alloc_count;
    input logic [ROW_LINES_W-1:0]   alloc_lines;
    input logic                     alloc_is_row;
    input logic [RM_W-1:0]          alloc_meta;
    input logic [DOMAIN_W-1:0]      alloc_domain;
    input logic [LINE_ID_W-1:0]     alloc_first_line;
    input logic [LINE_ID_W-1:0]     alloc_prev_line;
    input logic [LINE_ID_W-1:0]     link_mem [ROB_LINES];

    // Row lists, pick and walk
    input logic [NUM_DOMAINS*LINE_ID_W-1:0] list_head;
    input logic [NUM_DOMAINS*LINE_ID_W-1:0] list_tail;
    input logic [NUM_DOMAINS-1:0]   list_valid;
    input logic [NUM_DOMAINS-1:0]   list_wait;
    input logic [NUM_DOMAINS-1:0]   list_advance;
    input logic [LINE_ID_W-1:0]     head_next;
    input logic [LINK_W-1:0]        row_link_mem [ROB_LINES];
    input logic [META_RAM_W-1:0]    meta_mem [ROB_LINES];
    input logic [META_RAM_W-1:0]    meta_rdata;
    input logic                     pick_valid;
    input logic [DOMAIN_W-1:0]      pick_domain;
    input logic [LINE_ID_W-1:0]     pick_line;
    input logic [ROWQ_W-1:0]        rowq_mem [ROWQ_DEPTH];
    input logic [1:0]               rowq_rd_ptr;
    input logic [1:0]               rowq_wr_ptr;
    input logic [ROWQ_CNT_W-1:0]    rowq_used;
    input logic [ROW_LINES_W-1:0]   walk_index;
    input logic [LINE_ID_W-1:0]     walk_next_line;

    // What each head waits on, and the update table entries
    input logic [NUM_DOMAINS-1:0]   head_upd;
    input logic [NUM_DOMAINS-1:0]   head_urow;
    input logic [NUM_DOMAINS*QUEUE_W-1:0] head_queue;
    input logic [HEAD_W-1:0]        head_next_info;
    input logic [NUM_ENTS-1:0]      ent_live;
    input logic                     pick_fired;
    input logic [NUM_QUEUES-1:0]    pick_uroom;
    input logic                     rob_ent_free_valid;
    input logic [ENT_W-1:0]         rob_ent_free_idx;

    // Every reorder line is in exactly one place: the free list (the lines
    // not yet handed out, the free RAM and its head register), the item being
    // allocated, a row of a domain's list, the picked row, or the part of a
    // queued row not yet walked. Each domain's list holds its rows in grant
    // order. The walks unroll over every line and row, which is why this
    // module is bound at the reduced size only.

    function automatic logic [ROB_LINES-1:0] line_bit(input logic [LINE_ID_W-1:0] line);
        line_bit       = '0;
        line_bit[line] = 1'b1;
    endfunction

    function automatic logic item_reads(input logic [RM_W-1:0] meta);
        item_reads = meta[RM_KIND_LSB +: KIND_W] == KIND_ROW || meta[RM_KIND_LSB +: KIND_W] == KIND_GRAD ||
                     meta[RM_KIND_LSB +: KIND_W] == KIND_UPD;
    endfunction

    function automatic logic [ROW_LINES_W:0] item_lines(input logic [RM_W-1:0] meta);
        if (item_reads(meta)) begin
            item_lines = {1'b0, meta[RM_NLINES_LSB +: ROW_LINES_W]};
        end else begin
            item_lines = 1;
        end
    endfunction

    function automatic logic [HEAD_W-1:0] head_info(input logic [RM_W-1:0] meta);
        head_info = {meta[RM_UPD_BIT], meta[RM_KIND_LSB +: KIND_W] == KIND_UPD,
                     meta[RM_JSLOT_LSB + JSEQ_W +: QUEUE_W]};
    endfunction

    function automatic logic is_urow(input logic [RM_W-1:0] meta);
        is_urow = meta[RM_KIND_LSB +: KIND_W] == KIND_UPD;
    endfunction

    // A UPD always carries RM_UPD, so its head waits for row room
    function automatic logic urow_ok(input logic [RM_W-1:0] meta);
        urow_ok = !is_urow(meta) || meta[RM_UPD_BIT];
    endfunction

    // Marks count lines of a chain from first on in {twice, seen}, where
    // twice holds the lines marked before
    function automatic logic [2*ROB_LINES-1:0] mark_chain(input logic [2*ROB_LINES-1:0] marks,
                                                          input logic [LINE_ID_W-1:0] first,
                                                          input logic [ROW_LINES_W:0] count);
        logic [ROB_LINES-1:0] marked;
        logic [ROB_LINES-1:0] twice;
        logic [LINE_ID_W-1:0] line;
        {twice, marked} = marks;
        line = first;
        for (int i = 0; i < MAX_ROW_LINES; i++) begin
            if (i < count) begin
                twice  = twice | (marked & line_bit(line));
                marked = marked | line_bit(line);
                line   = link_mem[line];
            end
        end
        mark_chain = {twice, marked};
    endfunction

    logic [ROB_LINES-1:0]  seen;
    logic [ROB_LINES-1:0]  seen_twice;
    logic [ROB_LINES-1:0]  free_seen;
    logic [LINE_CNT_W:0]   held_ones;
    logic                  free_ok;
    logic                  alloc_ok;
    logic [NUM_DOMAINS-1:0] list_ok;
    logic [NUM_DOMAINS-1:0] order_ok;
    logic                  pick_ok;
    logic                  rowq_ok;
    logic [NUM_DOMAINS-1:0] info_ok;
    logic [NUM_ENTS-1:0]   ents;
    logic                  ents_ok;
    logic                  room_ok;

    always_comb begin
        logic [LINE_ID_W-1:0]   line;
        logic [LINE_ID_W-1:0]   row;
        logic [ROW_LINES_W:0]   size;
        logic [SEQ_W-1:0]       rows;
        logic                   going;
        logic [1:0]             slot;
        logic [ROWQ_W-1:0]      entry;
        logic [LINE_ID_W-1:0]   entry_line;
        logic [ROW_LINES_W-1:0] entry_lines;

        seen       = '0;
        seen_twice = '0;
        held_ones  = '0;
        ents       = '0;
        ents_ok    = 1'b1;

        // Free list
        free_ok = init_line <= ROB_LINES && free_ram_count <= ROB_LINES &&
                  free_wr_ptr == free_rd_ptr + free_ram_count[LINE_ID_W-1:0];
        for (int i = 0; i < ROB_LINES; i++) begin
            if (i >= init_line) begin
                {seen_twice, seen} = mark_chain({seen_twice, seen}, i[LINE_ID_W-1:0], 1);
            end
            if (i < free_ram_count) begin
                line               = free_mem[free_rd_ptr + i[LINE_ID_W-1:0]];
                {seen_twice, seen} = mark_chain({seen_twice, seen}, line, 1);
            end
        end
        if (free_head_valid) begin
            {seen_twice, seen} = mark_chain({seen_twice, seen}, free_head_line, 1);
        end
        free_seen = seen;

        // Item being allocated
        if (alloc_busy && is_urow(alloc_meta)) begin
            ents[alloc_meta[RM_ENT_LSB +: ENT_W]] = 1'b1;
        end
        ents_ok = !alloc_busy || urow_ok(alloc_meta);
        alloc_ok = alloc_busy ?
                   (alloc_count < alloc_lines && {1'b0, alloc_lines} == item_lines(alloc_meta) &&
                    alloc_is_row == item_reads(alloc_meta) &&
                    alloc_seq == grant_seq[alloc_domain] - 1'b1 &&
                    (alloc_count == 0 || line_seq[alloc_first_line] == alloc_seq)) :
                   alloc_count == 0;
        line = alloc_first_line;
        for (int i = 0; i < MAX_ROW_LINES; i++) begin
            if (alloc_busy && i < alloc_count) begin
                seen_twice = seen_twice | (seen & line_bit(line));
                seen       = seen | line_bit(line);
                if (i == alloc_count - 1) begin
                    alloc_ok = alloc_ok && line == alloc_prev_line;
                end
                line = link_mem[line];
            end
        end

        // Row lists, each walked from its head to its tail. In the
        // cycle after a pick the head register still holds the
        // picked row, and the list goes on from the row link read.
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            row      = list_advance[d] ? head_next : list_head[d*LINE_ID_W +: LINE_ID_W];
            going    = list_valid[d];
            rows     = '0;
            list_ok[d]  = list_wait[d] == (pick_valid && pick_domain == d) &&
                          (!list_advance[d] || (list_wait[d] && list_valid[d]));
            order_ok[d] = 1'b1;
            info_ok[d]  = !going ||
                          (list_advance[d] ? head_next_info == head_info(meta_mem[row][RM_W-1:0]) :
                           {head_upd[d], head_urow[d], head_queue[d*QUEUE_W +: QUEUE_W]} ==
                           head_info(meta_mem[row][RM_W-1:0]));
            for (int r = 0; r < ROB_LINES; r++) begin
                if (going) begin
                    order_ok[d] = order_ok[d] && line_seq[row] == leave_seq[d] + rows;
                    size       = item_lines(meta_mem[row][RM_W-1:0]);
                    list_ok[d] = list_ok[d] && size != 0;
                    {seen_twice, seen} = mark_chain({seen_twice, seen}, row, size);
                    ents_ok = ents_ok && urow_ok(meta_mem[row][RM_W-1:0]);
                    if (is_urow(meta_mem[row][RM_W-1:0])) begin
                        ents_ok = ents_ok && !ents[meta_mem[row][RM_ENT_LSB +: ENT_W]];
                        ents[meta_mem[row][RM_ENT_LSB +: ENT_W]] = 1'b1;
                    end
                    rows = rows + 1'b1;
                    if (row == list_tail[d*LINE_ID_W +: LINE_ID_W]) begin
                        going = 1'b0;
                    end else begin
                        info_ok[d] = info_ok[d] && row_link_mem[row][LINK_W-1:LINE_ID_W] ==
                                     head_info(meta_mem[row_link_mem[row][LINE_ID_W-1:0]][RM_W-1:0]);
                        row = row_link_mem[row][LINE_ID_W-1:0];
                    end
                end
            end
            list_ok[d]  = list_ok[d] && !going;
            order_ok[d] = order_ok[d] &&
                          grant_seq[d] - leave_seq[d] == rows + (alloc_busy && alloc_domain == d);
        end

        // Picked row
        size    = item_lines(meta_rdata[RM_W-1:0]);
        pick_ok = !pick_valid || size != 0;
        if (pick_valid) begin
            {seen_twice, seen} = mark_chain({seen_twice, seen}, pick_line, size);
        end

        // Entries: each UPD not yet announced or freed holds its own, and a
        // dropped UPD holds it until its free pulse is seen
        if (pick_valid && is_urow(meta_rdata[RM_W-1:0])) begin
            ents_ok = ents_ok && urow_ok(meta_rdata[RM_W-1:0]) && !ents[meta_rdata[RM_ENT_LSB +: ENT_W]];
            ents[meta_rdata[RM_ENT_LSB +: ENT_W]] = 1'b1;
        end
        if (rob_ent_free_valid) begin
            ents_ok = ents_ok && !ents[rob_ent_free_idx];
            ents[rob_ent_free_idx] = 1'b1;
        end
        ents_ok = ents_ok && ents == ent_live;
        room_ok = pick_fired == pick_valid &&
                  (!pick_valid || !is_urow(meta_rdata[RM_W-1:0]) ||
                   pick_uroom[meta_rdata[RM_JSLOT_LSB + JSEQ_W +: QUEUE_W]]);

        // Row queue. The head row has walk_index lines freed, and
        // its next line is the one the walk read last.
        rowq_ok = rowq_rd_ptr < ROWQ_DEPTH && rowq_wr_ptr < ROWQ_DEPTH &&
                  rowq_used + pick_valid <= ROWQ_DEPTH &&
                  rowq_wr_ptr == (rowq_rd_ptr + rowq_used) % ROWQ_DEPTH &&
                  (rowq_used != 0 || walk_index == 0);
        for (int k = 0; k < ROWQ_DEPTH; k++) begin
            slot         = 2'((rowq_rd_ptr + k) % ROWQ_DEPTH);
            entry        = rowq_mem[slot];
            entry_lines  = entry[2 * LINE_ID_W + SB_CNT_W +: ROW_LINES_W];
            entry_line   = entry[ROWQ_W - DOMAIN_W - LINE_ID_W +: LINE_ID_W];
            if (k < rowq_used) begin
                rowq_ok = rowq_ok && entry_lines != 0;
                size = {1'b0, entry_lines};
                line = entry_line;
                if (k == 0) begin
                    rowq_ok = rowq_ok && walk_index < entry_lines;
                    if (walk_index != 0) begin
                        size = size - walk_index;
                        line = walk_next_line;
                    end
                end
                {seen_twice, seen} = mark_chain({seen_twice, seen}, line, size);
            end
        end

        for (int i = 0; i < ROB_LINES; i++) begin
            held_ones = held_ones + held[i];
        end
    end

    l_free: assert property (@(posedge clk) disable iff (!rst_n) free_ok);
    l_once: assert property (@(posedge clk) disable iff (!rst_n) &seen && seen_twice == '0);
    l_held: assert property (@(posedge clk) disable iff (!rst_n)
        held == ~free_seen && held_count == held_ones);
    l_alloc: assert property (@(posedge clk) disable iff (!rst_n) alloc_ok);
    l_lists: assert property (@(posedge clk) disable iff (!rst_n) &list_ok);
    l_order: assert property (@(posedge clk) disable iff (!rst_n) &order_ok);
    l_pick: assert property (@(posedge clk) disable iff (!rst_n) pick_ok);
    l_rowq: assert property (@(posedge clk) disable iff (!rst_n) rowq_ok);
    l_info: assert property (@(posedge clk) disable iff (!rst_n) &info_ok);
    l_ents: assert property (@(posedge clk) disable iff (!rst_n) ents_ok);
    l_room: assert property (@(posedge clk) disable iff (!rst_n) room_ok);

endmodule

bind emp_rob emp_rob_lemmas_fv u_rob_lemmas_fv (
    .clk              (clk),
    .rst_n            (rst_n),
    .held             (u_rob_fv.held),
    .held_count       (u_rob_fv.held_count),
    .grant_seq        (u_rob_fv.grant_seq),
    .leave_seq        (u_rob_fv.leave_seq),
    .alloc_seq        (u_rob_fv.alloc_seq),
    .line_seq         (u_rob_fv.line_seq),
    .init_line        (init_line),
    .free_wr_ptr      (free_wr_ptr),
    .free_rd_ptr      (free_rd_ptr),
    .free_ram_count   (free_ram_count),
    .free_head_valid  (free_head_valid),
    .free_head_line   (free_head_line),
    .free_mem         (u_free_ram.g_flop.mem),
    .alloc_busy       (u_alloc.alloc_busy),
    .alloc_count      (u_alloc.alloc_count),
    .alloc_lines      (u_alloc.alloc_lines),
    .alloc_is_row     (u_alloc.alloc_is_row),
    .alloc_meta       (u_alloc.alloc_meta),
    .alloc_domain     (alloc_domain),
    .alloc_first_line (u_alloc.alloc_first_line),
    .alloc_prev_line  (alloc_prev_line),
    .link_mem         (u_lines.u_walk_link_ram.g_flop.mem),
    .list_head        (u_release.list_head),
    .list_tail        (u_release.list_tail),
    .list_valid       (u_release.list_valid),
    .list_wait        (u_release.list_wait),
    .list_advance     (u_release.list_advance),
    .head_next        (u_release.head_next),
    .row_link_mem     (u_release.u_row_link_ram.g_flop.mem),
    .meta_mem         (u_release.u_meta_ram.g_flop.mem),
    .meta_rdata       (u_release.meta_rdata),
    .pick_valid       (u_release.pick_valid_s1),
    .pick_domain      (u_release.pick_domain_s1),
    .pick_line        (u_release.pick_line_s1),
    .rowq_mem         (u_release.u_rowq.mem),
    .rowq_rd_ptr      (u_release.u_rowq.rd_ptr),
    .rowq_wr_ptr      (u_release.u_rowq.wr_ptr),
    .rowq_used        (u_release.u_rowq.used),
    .walk_index       (u_release.walk_index),
    .walk_next_line   (walk_next_line),
    .head_upd         (u_release.head_upd),
    .head_urow        (u_release.head_urow),
    .head_queue       (u_release.head_queue),
    .head_next_info   (u_release.head_next_info),
    .ent_live         (u_rob_fv.ent_live),
    .pick_fired       (u_rob_fv.pick_fired),
    .pick_uroom       (u_rob_fv.pick_uroom),
    .rob_ent_free_valid (rob_ent_free_valid),
    .rob_ent_free_idx   (rob_ent_free_idx)
);
