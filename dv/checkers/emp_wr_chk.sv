// Bound checker of emp_wr: input and AXI handshakes, burst shape, W beats per
// burst, responses per ID, the completion rules per job slot, the output room,
// and for update rows their strobes, room and entry frees.
module emp_wr_chk (
    clk,
    rst_n,
    job_capture,
    job_jslot,
    job_dim,
    job_bf16,
    rob_bag_valid,
    rob_bag_domain,
    rob_bag_jslot,
    rob_bag_dim,
    wr_d_room,
    queue_load,
    table_full,
    dataq_valid,
    data_queue,
    red_out_valid,
    wr_out_ready,
    red_out_data,
    red_out_group,
    red_out_last,
    red_out_meta,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bvalid,
    axi_bready,
    burst_push,
    burst_jslot,
    burst_line,
    burst_len,
    burst_bag,
    bag_end,
    end_push,
    end_jslot,
    rsp_valid,
    rsp_jslot,
    rsp_cpl,
    cpl_valid,
    cpl_ready,
    cpl_jslot,
    wr_cpl_valid,
    wr_cpl_jslot,
    upd_out_valid,
    wr_upd_ready,
    upd_out_meta,
    upd_out_index,
    upd_out_last,
    rob_urow_valid,
    rob_urow_jslot,
    wr_q_uroom,
    row_load,
    rowq_valid,
    row_queue,
    row_push,
    row_jslot,
    row_end_push,
    row_end_jslot,
    issue,
    take_row,
    issue_line,
    issue_len,
    order_row,
    wr_ent_free_valid,
    wr_ent_free_idx
);

`include "emp_defs.vh"

    input logic                          clk;
    input logic                          rst_n;
    input logic                          job_capture;
    input logic [JSLOT_W-1:0]            job_jslot;
    input logic [DIM_W-1:0]              job_dim;
    input logic                          job_bf16;
    input logic                          rob_bag_valid;
    input logic [DOMAIN_W-1:0]           rob_bag_domain;
    input logic [JSLOT_W-1:0]            rob_bag_jslot;
    input logic [DIM_W-1:0]              rob_bag_dim;
    input logic [NUM_DOMAINS-1:0]        wr_d_room;
    input logic [5:0]                    queue_load [0:NUM_QUEUES-1];
    input logic [NUM_QUEUES-1:0]         table_full;
    input logic                          dataq_valid;
    input logic [QUEUE_W-1:0]            data_queue;
    input logic                          red_out_valid;
    input logic                          wr_out_ready;
    input logic [FIN_W-1:0]              red_out_data;
    input logic [FIN_GROUP_W-1:0]        red_out_group;
    input logic                          red_out_last;
    input logic [RM_W-1:0]               red_out_meta;
    input logic [AXI_ID_W-1:0]           axi_awid;
    input logic [ADDR_W-1:0]             axi_awaddr;
    input logic [AXI_LEN_W-1:0]          axi_awlen;
    input logic [2:0]                    axi_awsize;
    input logic [1:0]                    axi_awburst;
    input logic                          axi_awlock;
    input logic [3:0]                    axi_awcache;
    input logic [2:0]                    axi_awprot;
    input logic                          axi_awvalid;
    input logic                          axi_awready;
    input logic [AXI_DATA_W-1:0]         axi_wdata;
    input logic [AXI_STRB_W-1:0]         axi_wstrb;
    input logic                          axi_wlast;
    input logic                          axi_wvalid;
    input logic                          axi_wready;
    input logic [AXI_ID_W-1:0]           axi_bid;
    input logic                          axi_bvalid;
    input logic                          axi_bready;
    input logic                          burst_push;
    input logic [JSLOT_W-1:0]            burst_jslot;
    input logic [ADDR_W-LINE_OFS_W-1:0]  burst_line;
    input logic [3:0]                    burst_len;
    input logic                          burst_bag;
    input logic                          bag_end;
    input logic                          end_push;
    input logic [JSLOT_W-1:0]            end_jslot;
    input logic                          rsp_valid;
    input logic [JSLOT_W-1:0]            rsp_jslot;
    input logic                          rsp_cpl;
    input logic                          cpl_valid;
    input logic                          cpl_ready;
    input logic [JSLOT_W-1:0]            cpl_jslot;
    input logic                          wr_cpl_valid;
    input logic [JSLOT_W-1:0]            wr_cpl_jslot;
    input logic                          upd_out_valid;
    input logic                          wr_upd_ready;
    input logic [RM_W-1:0]               upd_out_meta;
    input logic [UPD_GROUP_W-1:0]        upd_out_index;
    input logic                          upd_out_last;
    input logic                          rob_urow_valid;
    input logic [JSLOT_W-1:0]            rob_urow_jslot;
    input logic [NUM_QUEUES-1:0]         wr_q_uroom;
    input logic [6:0]                    row_load [0:NUM_QUEUES-1];
    input logic                          rowq_valid;
    input logic [QUEUE_W-1:0]            row_queue;
    input logic                          row_push;
    input logic [JSLOT_W-1:0]            row_jslot;
    input logic                          row_end_push;
    input logic [JSLOT_W-1:0]            row_end_jslot;
    input logic                          issue;
    input logic                          take_row;
    input logic [ADDR_W-LINE_OFS_W-1:0]  issue_line;
    input logic [5:0]                    issue_len;
    input logic                          order_row;
    input logic                          wr_ent_free_valid;
    input logic [ENT_W-1:0]              wr_ent_free_idx;

    localparam MAX_BURST_BEATS = 16;
    localparam PAGE_LINE_W     = PAGE_OFS_W - LINE_OFS_W;
    localparam BAG_ENTRIES     = 20;
    localparam ROW_ENTRIES     = 56;
    localparam LOAD_LIMIT      = BAG_ENTRIES - JOBS_PER_QUEUE;

    wire [KIND_W-1:0]  item_kind  = red_out_meta[RM_KIND_LSB+:KIND_W];
    wire [JSLOT_W-1:0] item_jslot = red_out_meta[RM_JSLOT_LSB+:JSLOT_W];
    wire [BAG_W-1:0]   item_bag   = red_out_meta[RM_BAG_LSB+:BAG_W];
    wire               item_data  = (item_kind != KIND_FAULT) && (item_kind != KIND_END);

    // Handshakes hold
    a_red_hold: assert property (@(posedge clk) disable iff (!rst_n)
        red_out_valid && !wr_out_ready |=> red_out_valid &&
        $stable({red_out_data, red_out_group, red_out_last, red_out_meta}));

    a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
        axi_awvalid && !axi_awready |=> axi_awvalid &&
        $stable({axi_awid, axi_awaddr, axi_awlen}));

    a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
        axi_wvalid && !axi_wready |=> axi_wvalid &&
        $stable({axi_wdata, axi_wstrb, axi_wlast}));

    a_bready: assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> axi_bready);

    // Burst shape
    a_aw_fixed: assert property (@(posedge clk) disable iff (!rst_n)
        axi_awvalid |-> axi_awsize == AXI_SIZE_64B && axi_awburst == AXI_BURST_INCR &&
                        !axi_awlock && axi_awcache == AXI_CACHE_DEFAULT &&
                        axi_awprot == AXI_PROT_DEFAULT && axi_awid[AXI_ID_W-1:QUEUE_W] == '0 &&
                        axi_awaddr[LINE_OFS_W-1:0] == '0 && axi_awlen < MAX_ROW_LINES);

    a_aw_page: assert property (@(posedge clk) disable iff (!rst_n)
        axi_awvalid |-> int'(axi_awaddr[PAGE_OFS_W-1:LINE_OFS_W]) + int'(axi_awlen) < (1 << PAGE_LINE_W));

    a_burst_page: assert property (@(posedge clk) disable iff (!rst_n)
        burst_push |-> int'(burst_line[PAGE_LINE_W-1:0]) + int'(burst_len) < (1 << PAGE_LINE_W));

    a_w_strobe: assert property (@(posedge clk) disable iff (!rst_n)
        axi_wvalid |-> axi_wstrb != '0);

    // Output room. emp_rob releases a bag start only while its domain has
    // room, and then no burst of a released bag and no completion record ever
    // waits for a free entry of its queue's outstanding table. A pulse may
    // follow the cycle that saw the bit, if the domain sent no pulse in that
    // cycle, which still leaves at most two pulses outside the registered load.
    logic [NUM_DOMAINS-1:0] room_last;
    logic [NUM_DOMAINS-1:0] pulse_last;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            room_last  <= '0;
            pulse_last <= '0;
        end else begin
            room_last  <= wr_d_room;
            pulse_last <= rob_bag_valid ? (NUM_DOMAINS'(1) << rob_bag_domain) : '0;
        end
    end

    a_room_release: assert property (@(posedge clk) disable iff (!rst_n)
        rob_bag_valid |-> wr_d_room[rob_bag_domain] ||
                          (room_last[rob_bag_domain] && !pulse_last[rob_bag_domain]));

    a_data_no_wait: assert property (@(posedge clk) disable iff (!rst_n)
        dataq_valid && !ungated[data_queue] |-> !table_full[data_queue]);

    a_cpl_no_wait: assert property (@(posedge clk) disable iff (!rst_n)
        cpl_valid && !ungated[cpl_jslot[JSLOT_W-1-:QUEUE_W]] |-> !table_full[cpl_jslot[JSLOT_W-1-:QUEUE_W]]);

    genvar load_queue;
    generate
        for (load_queue = 0; load_queue < NUM_QUEUES; load_queue = load_queue + 1) begin : g_load
            a_load_limit: assert property (@(posedge clk) disable iff (!rst_n)
                !ungated[load_queue] |-> queue_load[load_queue] <= LOAD_LIMIT);
        end
    endgenerate

    // Update row room. A row announced on rob_urow saw its queue's bit in that
    // cycle or the one before, and then no row burst waits for a table entry
    // and the queue's row load stays within its share of the table.
    logic [NUM_QUEUES-1:0] uroom_last;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) uroom_last <= '0;
        else uroom_last <= wr_q_uroom;
    end

    wire [QUEUE_W-1:0] urow_queue = rob_urow_jslot[JSLOT_W-1-:QUEUE_W];

    a_urow_room: assert property (@(posedge clk) disable iff (!rst_n)
        rob_urow_valid |-> wr_q_uroom[urow_queue] || uroom_last[urow_queue])
        else $error("row of queue %0d released without room", urow_queue);

    a_row_no_wait: assert property (@(posedge clk) disable iff (!rst_n)
        rowq_valid && !row_ungated[row_queue] |-> !table_full[row_queue])
        else $error("row burst of queue %0d waits for a table entry", row_queue);

    genvar row_load_queue;
    generate
        for (row_load_queue = 0; row_load_queue < NUM_QUEUES; row_load_queue = row_load_queue + 1) begin : g_row_load
            a_row_load_limit: assert property (@(posedge clk) disable iff (!rst_n)
                !row_ungated[row_load_queue] |-> row_load[row_load_queue] <= ROW_ENTRIES)
                else $error("row load of queue %0d is %0d", row_load_queue, row_load[row_load_queue]);
        end
    endgenerate

    // Rows arrive whole and in order, FAULT and END as one transfer
    wire [KIND_W-1:0]  upd_kind  = upd_out_meta[RM_KIND_LSB+:KIND_W];
    wire [JSLOT_W-1:0] upd_jslot = upd_out_meta[RM_JSLOT_LSB+:JSLOT_W];
    wire               upd_row   = (upd_kind != KIND_FAULT) && (upd_kind != KIND_END);
    wire [ADDR_W-1:0]  upd_addr  = upd_out_meta[RM_DETAIL_LSB+:ADDR_W];
    wire [DIM_W-1:0]   upd_dim   = upd_out_meta[RM_DIM_LSB+:DIM_W];
    wire [FMT_W-1:0]   upd_fmt   = upd_out_meta[RM_FMT_LSB+:FMT_W];
    wire               upd_state = upd_out_meta[RM_STATE_BIT];
    wire [ENT_W-1:0]   upd_ent   = upd_out_meta[RM_ENT_LSB+:ENT_W];

    a_upd_hold: assert property (@(posedge clk) disable iff (!rst_n)
        upd_out_valid && !wr_upd_ready |=> upd_out_valid &&
        $stable({upd_out_meta, upd_out_index, upd_out_last}));

    function automatic int row_groups(logic [DIM_W-1:0] dim, logic [FMT_W-1:0] fmt);
        int words;
        words = (fmt == FMT_FP32) ? int'(dim) : int'(dim) / 2;
        return (fmt == FMT_FP32) ? (words + 15) / 16 : (words + 7) / 8;
    endfunction

    function automatic int row_end_byte(logic [ADDR_W-1:0] addr, logic [DIM_W-1:0] dim,
                                        logic [FMT_W-1:0] fmt, logic state);
        return int'(addr[LINE_OFS_W-1:0]) + int'(dim) * ((fmt == FMT_FP32) ? 4 : 2) + (state ? STATE_BYTES : 0);
    endfunction

    typedef struct {
        longint unsigned start;
        longint unsigned stop;
    } extent_t;

    bit               in_row;
    logic [RM_W-1:0]  row_meta;
    int               row_group;
    bit               ent_owned [0:NUM_ENTS-1];
    int               rows_seen;
    int               rows_freed;
    int               row_pending [0:NUM_QUEUES-1];
    bit [NUM_QUEUES-1:0] row_ungated;
    extent_t          row_extents[$];
    longint unsigned  row_burst_line[$];
    int               row_burst_len[$];
    int               row_beat;
    bit               aw_rows[$];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_row = 1'b0;
            row_group = 0;
            rows_seen = 0;
            rows_freed = 0;
            row_ungated = '0;
            row_extents.delete();
            row_burst_line.delete();
            row_burst_len.delete();
            row_beat = 0;
            aw_rows.delete();
            for (int e = 0; e < NUM_ENTS; e++) ent_owned[e] = 1'b0;
            for (int q = 0; q < NUM_QUEUES; q++) row_pending[q] = 0;
        end else begin
            if (rob_urow_valid) row_pending[urow_queue]++;

            if (upd_out_valid && wr_upd_ready) begin
                if (in_row) begin
                    assert (upd_row && upd_out_meta == row_meta && int'(upd_out_index) == row_group + 1)
                        else $error("row of slot %0d broken by another transfer (kind %0d index %0d after %0d, meta %h, was %h)", row_meta[RM_JSLOT_LSB+:JSLOT_W], upd_kind, upd_out_index, row_group, upd_out_meta, row_meta);
                end else begin
                    assert (upd_out_index == '0) else $error("row or marker starts at group %0d", upd_out_index);
                end
                if (!upd_row) begin
                    assert (upd_out_last) else $error("FAULT or END of slot %0d without last", upd_jslot);
                end else begin
                    assert (upd_out_last == (int'(upd_out_index) == row_groups(upd_dim, upd_fmt) - 1))
                        else $error("row of slot %0d: last on group %0d", upd_jslot, upd_out_index);
                    if (!in_row) begin
                        // Row start: owns its entry until the free, and was announced
                        assert (!ent_owned[upd_ent]) else $error("entry %0d in use by two rows", upd_ent);
                        ent_owned[upd_ent] = 1'b1;
                        rows_seen++;
                        assert (upd_addr[1:0] == 2'b00) else $error("row address %h is not 4-byte aligned", upd_addr);
                        row_extents.push_back('{start: longint'(upd_addr),
                                                stop: longint'(upd_addr - upd_addr[LINE_OFS_W-1:0]) +
                                                      row_end_byte(upd_addr, upd_dim, upd_fmt, upd_state)});
                        if (row_pending[upd_jslot[JSLOT_W-1-:QUEUE_W]] > 0) row_pending[upd_jslot[JSLOT_W-1-:QUEUE_W]]--;
                        else row_ungated[upd_jslot[JSLOT_W-1-:QUEUE_W]] = 1'b1;
                    end
                end
                in_row    = upd_row && !upd_out_last;
                row_meta  = upd_out_meta;
                row_group = int'(upd_out_index);
            end

            if (wr_ent_free_valid) begin
                assert (ent_owned[wr_ent_free_idx]) else $error("entry %0d freed with no row holding it", wr_ent_free_idx);
                ent_owned[wr_ent_free_idx] = 1'b0;
                rows_freed++;
            end

            // Bursts other than update rows stay at 16 beats
            if (axi_awvalid && axi_awready) begin
                assert (aw_rows.size() > 0) else $error("AW with nothing issued");
                assert (axi_awlen < MAX_BURST_BEATS || aw_rows[0])
                    else $error("write burst of %0d beats at %h is not an update row", axi_awlen + 1, axi_awaddr);
                void'(aw_rows.pop_front());
            end
            if (issue) aw_rows.push_back(take_row);

            // Strobes of row beats cover exactly the row and its state word
            if (take_row) begin
                row_burst_line.push_back(longint'(issue_line));
                row_burst_len.push_back(int'(issue_len));
            end
            if (axi_wvalid && axi_wready && order_row) begin
                longint unsigned line_addr;
                logic [AXI_STRB_W-1:0] expected;
                assert (row_burst_line.size() > 0 && row_extents.size() > 0)
                    else $error("row beat with no row burst issued");
                line_addr = (row_burst_line[0] + row_beat) << LINE_OFS_W;
                for (int b = 0; b < AXI_STRB_W; b++) begin
                    expected[b] = (line_addr + b >= row_extents[0].start) && (line_addr + b < row_extents[0].stop);
                end
                assert (axi_wstrb == expected)
                    else $error("row beat at %h: strobes %h, the row covers %h", line_addr, axi_wstrb, expected);
                if (axi_wlast) begin
                    assert (row_beat == row_burst_len[0]) else $error("row burst at %h ends early", line_addr);
                    void'(row_burst_line.pop_front());
                    void'(row_burst_len.pop_front());
                    row_beat = 0;
                end else begin
                    row_beat++;
                end
                if (line_addr + LINE_BYTES >= row_extents[0].stop) begin
                    assert (axi_wlast) else $error("row at %h goes on past its last byte", row_extents[0].start);
                    void'(row_extents.pop_front());
                end
            end
        end
    end

    // Bookkeeping in the testbench's own terms
    int unsigned aw_lens[$];
    int unsigned w_lens[$];
    int unsigned w_beats;
    int          id_open [0:NUM_QUEUES-1];
    int          slot_open [0:NUM_JSLOTS-1];
    bit          slot_live [0:NUM_JSLOTS-1];
    bit          slot_ended [0:NUM_JSLOTS-1];
    bit          slot_issued [0:NUM_JSLOTS-1];
    int          queue_order [0:NUM_QUEUES-1][$];
    bit          in_bag;
    int          slot_released [0:NUM_JSLOTS-1];
    logic [DIM_W-1:0] slot_dim [0:NUM_JSLOTS-1];
    int          slot_bound [0:NUM_JSLOTS-1];
    int          bag_bursts [0:NUM_JSLOTS-1];

    // Bursts a bag may close: n = (bytes + 48) / 64 beats completed, split at
    // 16 beats and once at a 4 KB boundary
    function automatic int bag_burst_bound(logic [DIM_W-1:0] dim, logic bf16);
        int bytes;
        int beats;
        bytes = int'(dim) * (bf16 ? 2 : 4);
        beats = (bytes + 48) / 64;
        return 1 + (beats - 1 + 15) / 16;
    endfunction
    logic [DOMAIN_W-1:0] queue_domain [0:NUM_QUEUES-1];
    bit [NUM_QUEUES-1:0] ungated;
    logic [JSLOT_W-1:0]     bag_jslot;
    logic [BAG_W-1:0]       bag_number;
    logic [FIN_GROUP_W-1:0] bag_group;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            aw_lens.delete();
            w_lens.delete();
            w_beats = 0;
            in_bag  = 1'b0;
            for (int i = 0; i < NUM_QUEUES; i++) begin
                id_open[i] = 0;
                queue_order[i].delete();
            end
            ungated = '0;
            for (int i = 0; i < NUM_JSLOTS; i++) begin
                slot_released[i] = 0;
                slot_bound[i]  = 0;
                bag_bursts[i]  = 0;
                slot_open[i]   = 0;
                slot_live[i]   = 1'b0;
                slot_ended[i]  = 1'b0;
                slot_issued[i] = 1'b0;
            end
        end else begin
            // W beats per burst in AW order
            if (axi_awvalid && axi_awready) begin
                aw_lens.push_back(axi_awlen);
                id_open[axi_awid[QUEUE_W-1:0]]++;
            end
            if (axi_wvalid && axi_wready) begin
                if (axi_wlast) begin
                    w_lens.push_back(w_beats);
                    w_beats = 0;
                end else begin
                    w_beats++;
                    assert (w_beats < MAX_ROW_LINES) else $error("W burst longer than %0d beats", MAX_ROW_LINES);
                end
            end
            while (aw_lens.size() > 0 && w_lens.size() > 0) begin
                assert (aw_lens[0] == w_lens[0])
                    else $error("W burst of %0d beats against AWLEN %0d", w_lens[0] + 1, aw_lens[0]);
                void'(aw_lens.pop_front());
                void'(w_lens.pop_front());
            end
            if (axi_bvalid && axi_bready) begin
                assert (id_open[axi_bid[QUEUE_W-1:0]] > 0) else $error("B on ID %0d with no write open", axi_bid);
                id_open[axi_bid[QUEUE_W-1:0]]--;
            end

            // Groups of a bag arrive whole and in order
            if (red_out_valid && wr_out_ready) begin
                if (in_bag) begin
                    assert (item_data && item_jslot == bag_jslot && item_bag == bag_number &&
                            red_out_group == bag_group + 1'b1)
                        else $error("bag of slot %0d broken by another item", bag_jslot);
                end else if (item_data) begin
                    assert (red_out_group == '0) else $error("bag starts at group %0d", red_out_group);
                end
                assert (slot_live[item_jslot] && !slot_ended[item_jslot])
                    else $error("item for slot %0d that has no running job", item_jslot);
                // Released bags of each slot, in the terms of emp_rob. A queue
                // that gets a bag nobody released is outside the room scheme
                // (emp_rob not yet releasing by room), and its room checks stop.
                if (item_data && !in_bag) begin
                    if (slot_released[item_jslot] > 0) slot_released[item_jslot]--;
                    else ungated[item_jslot[JSLOT_W-1-:QUEUE_W]] = 1'b1;
                end
                // A FAULT or END follows at most the one released bag that it cuts
                if (item_kind == KIND_FAULT) begin
                    assert (slot_released[item_jslot] <= 1)
                        else $error("FAULT of slot %0d with %0d released bags behind it", item_jslot, slot_released[item_jslot]);
                    slot_released[item_jslot] = 0;
                end
                if (item_kind == KIND_END) begin
                    assert (slot_released[item_jslot] <= 1)
                        else $error("END of slot %0d with %0d released bags behind it", item_jslot, slot_released[item_jslot]);
                    slot_released[item_jslot] = 0;
                end
                in_bag     = item_data && !red_out_last;
                bag_jslot  = item_jslot;
                bag_number = item_bag;
                bag_group  = red_out_group;
            end

            // Job slots
            if (burst_push) begin
                slot_open[burst_jslot]++;
            end
            if (row_push) begin
                slot_open[row_jslot]++;
            end
            if (burst_push && burst_bag) begin
                bag_bursts[burst_jslot]++;
                assert (bag_bursts[burst_jslot] <= slot_bound[burst_jslot])
                    else $error("bag of slot %0d closed %0d bursts, bound %0d", burst_jslot,
                                bag_bursts[burst_jslot], slot_bound[burst_jslot]);
            end
            if (bag_end) begin
                bag_bursts[burst_jslot] = 0;
            end
            if (rsp_valid && !rsp_cpl) begin
                assert (slot_open[rsp_jslot] > 0) else $error("response for slot %0d with nothing open", rsp_jslot);
                slot_open[rsp_jslot]--;
            end
            if (end_push) begin
                slot_ended[end_jslot] = 1'b1;
            end
            if (row_end_push) begin
                assert (slot_live[row_end_jslot] && !slot_ended[row_end_jslot])
                    else $error("row END for slot %0d that has no running job", row_end_jslot);
                slot_ended[row_end_jslot] = 1'b1;
            end
            if (cpl_valid && cpl_ready) begin
                assert (slot_live[cpl_jslot] && slot_ended[cpl_jslot] && !slot_issued[cpl_jslot] &&
                        slot_open[cpl_jslot] == 0)
                    else $error("record of slot %0d issued early", cpl_jslot);
                assert (queue_order[cpl_jslot[JSLOT_W-1-:QUEUE_W]].size() > 0 && queue_order[cpl_jslot[JSLOT_W-1-:QUEUE_W]][0] == cpl_jslot)
                    else $error("record of slot %0d out of ring order", cpl_jslot);
                void'(queue_order[cpl_jslot[JSLOT_W-1-:QUEUE_W]].pop_front());
                slot_issued[cpl_jslot] = 1'b1;
            end
            if (wr_cpl_valid) begin
                assert (slot_issued[wr_cpl_jslot]) else $error("completion of slot %0d without a record", wr_cpl_jslot);
                slot_live[wr_cpl_jslot]   = 1'b0;
                slot_ended[wr_cpl_jslot]  = 1'b0;
                slot_issued[wr_cpl_jslot] = 1'b0;
            end
            if (rob_bag_valid) begin
                assert (slot_live[rob_bag_jslot] && !slot_ended[rob_bag_jslot] && rob_bag_dim == slot_dim[rob_bag_jslot])
                    else $error("bag start of slot %0d that has no running job of dimension %0d", rob_bag_jslot, rob_bag_dim);
                if (slot_released[rob_bag_jslot] > 0 || slot_open[rob_bag_jslot] > 0) begin
                    assert (queue_domain[rob_bag_jslot[JSLOT_W-1-:QUEUE_W]] == rob_bag_domain)
                        else $error("queue %0d changed domain in mid-job", rob_bag_jslot[JSLOT_W-1-:QUEUE_W]);
                end
                queue_domain[rob_bag_jslot[JSLOT_W-1-:QUEUE_W]] = rob_bag_domain;
                slot_released[rob_bag_jslot]++;
            end
            if (job_capture) begin
                assert (!slot_live[job_jslot]) else $error("slot %0d captured while in use", job_jslot);
                slot_live[job_jslot] = 1'b1;
                slot_dim[job_jslot] = job_dim;
                slot_bound[job_jslot] = bag_burst_bound(job_dim, job_bf16);
                bag_bursts[job_jslot] = 0;
                slot_released[job_jslot] = 0;
                queue_order[job_jslot[JSLOT_W-1-:QUEUE_W]].push_back(job_jslot);
            end
        end
    end

endmodule

bind emp_wr emp_wr_chk u_emp_wr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_capture   (job_capture),
    .job_jslot     (dfetch_job_jslot),
    .job_dim       (dfetch_job_dim),
    .job_bf16      (dfetch_job_out_bf16),
    .rob_bag_valid (rob_bag_valid),
    .rob_bag_domain(rob_bag_domain),
    .rob_bag_jslot (rob_bag_jslot),
    .rob_bag_dim   (rob_bag_dim),
    .wr_d_room     (wr_d_room),
    .queue_load    (u_room.queue_load),
    .table_full    (u_axi.table_full),
    .dataq_valid   (u_axi.dataq_valid),
    .data_queue    (u_axi.data_queue),
    .red_out_valid (red_out_valid),
    .wr_out_ready  (wr_out_ready),
    .red_out_data  (red_out_data),
    .red_out_group (red_out_group),
    .red_out_last  (red_out_last),
    .red_out_meta  (red_out_meta),
    .axi_awid      (axi_awid),
    .axi_awaddr    (axi_awaddr),
    .axi_awlen     (axi_awlen),
    .axi_awsize    (axi_awsize),
    .axi_awburst   (axi_awburst),
    .axi_awlock    (axi_awlock),
    .axi_awcache   (axi_awcache),
    .axi_awprot    (axi_awprot),
    .axi_awvalid   (axi_awvalid),
    .axi_awready   (axi_awready),
    .axi_wdata     (axi_wdata),
    .axi_wstrb     (axi_wstrb),
    .axi_wlast     (axi_wlast),
    .axi_wvalid    (axi_wvalid),
    .axi_wready    (axi_wready),
    .axi_bid       (axi_bid),
    .axi_bvalid    (axi_bvalid),
    .axi_bready    (axi_bready),
    .burst_push    (burst_push),
    .burst_jslot   (burst_jslot),
    .burst_line    (burst_line),
    .burst_len     (burst_len),
    .burst_bag     (burst_bag),
    .bag_end       (bag_end_push),
    .end_push      (end_push),
    .end_jslot     (end_jslot),
    .rsp_valid     (rsp_valid),
    .rsp_jslot     (rsp_jslot),
    .rsp_cpl       (rsp_cpl),
    .cpl_valid     (cpl_valid),
    .cpl_ready     (cpl_ready),
    .cpl_jslot     (cpl_jslot),
    .wr_cpl_valid  (wr_cpl_valid),
    .wr_cpl_jslot  (wr_cpl_jslot),
    .upd_out_valid (upd_out_valid),
    .wr_upd_ready  (wr_upd_ready),
    .upd_out_meta  (upd_out_meta),
    .upd_out_index (upd_out_index),
    .upd_out_last  (upd_out_last),
    .rob_urow_valid(rob_urow_valid),
    .rob_urow_jslot(rob_urow_jslot),
    .wr_q_uroom    (wr_q_uroom),
    .row_load      (u_uroom.queue_load),
    .rowq_valid    (u_axi.rowq_valid),
    .row_queue     (u_axi.urow_queue),
    .row_push      (row_push),
    .row_jslot     (row_jslot),
    .row_end_push  (row_end_push),
    .row_end_jslot (row_end_jslot),
    .issue         (u_axi.issue),
    .take_row      (u_axi.take_row),
    .issue_line    (u_axi.issue_line),
    .issue_len     (u_axi.issue_len),
    .order_row     (u_axi.order_row),
    .wr_ent_free_valid(wr_ent_free_valid),
    .wr_ent_free_idx(wr_ent_free_idx)
);
