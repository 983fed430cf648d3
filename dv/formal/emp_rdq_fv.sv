// Formal properties of emp_rdq, bound into the unit.
module emp_rdq_fv (
    clk,
    rst_n,
    sched_ctl_valid,
    sched_ctl_beats,
    sched_ctl_dest,
    sched_ctl_dest_id,
    rdq_ctl_ready,
    rob_burst_valid,
    rob_burst_beats,
    rdq_burst_ready,
    axi_arid,
    axi_arlen,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    rdq_desc_valid,
    rdq_desc_dslot,
    rdq_stage_valid,
    rdq_stage_line,
    rdq_rob_valid,
    rdq_rob_tag,
    rdq_rob_last,
    rdq_tag_free_valid,
    take,
    take_id,
    next_tag,
    free_tag,
    tag_free,
    next_valid,
    ar_skid_valid,
    ar_skid_id,
    ar_skid_len,
    tag_class,
    tag_dest,
    tag_next,
    id_busy,
    id_head,
    id_tail,
    id_beat
);

`include "emp_defs.vh"

    localparam NUM_IDS   = NUM_DOMAINS << AXI_SUB_W;
    // One bit over the tag width, so that all tags in flight on one ID do not
    // wrap the count to zero
    localparam SEQ_W     = TAG_W + 1;

    localparam [1:0] CLASS_DESC  = 2'd0;
    localparam [1:0] CLASS_STAGE = 2'd1;
    localparam [1:0] CLASS_ROB   = 2'd2;

    input logic                     clk;
    input logic                     rst_n;
    input logic                     sched_ctl_valid;
    input logic [CTL_BEATS_W-1:0]   sched_ctl_beats;
    input logic [DEST_W-1:0]        sched_ctl_dest;
    input logic [STAGE_ID_W-1:0]    sched_ctl_dest_id;
    input logic                     rdq_ctl_ready;
    input logic                     rob_burst_valid;
    input logic [BURST_BEATS_W-1:0] rob_burst_beats;
    input logic                     rdq_burst_ready;
    input logic [AXI_ID_W-1:0]      axi_arid;
    input logic [AXI_LEN_W-1:0]     axi_arlen;
    input logic                     axi_arvalid;
    input logic                     axi_arready;
    input logic [AXI_ID_W-1:0]      axi_rid;
    input logic                     axi_rlast;
    input logic                     axi_rvalid;
    input logic                     axi_rready;
    input logic                     rdq_desc_valid;
    input logic [DSLOT_W-1:0]       rdq_desc_dslot;
    input logic                     rdq_stage_valid;
    input logic [STAGE_ID_W-1:0]    rdq_stage_line;
    input logic                     rdq_rob_valid;
    input logic [TAG_W-1:0]         rdq_rob_tag;
    input logic                     rdq_rob_last;
    input logic                     rdq_tag_free_valid;
    input logic                     take;
    input logic [AXI_ID_W-1:0]      take_id;
    input logic [TAG_W-1:0]         next_tag;
    input logic [TAG_W-1:0]         free_tag;
    input logic [NUM_TAGS-1:0]      tag_free;
    input logic                     next_valid;
    input logic                     ar_skid_valid;
    input logic [AXI_ID_W-1:0]      ar_skid_id;
    input logic [AXI_LEN_W-1:0]     ar_skid_len;
    input logic [1:0]               tag_class [NUM_TAGS];
    input logic [STAGE_ID_W-1:0]    tag_dest  [NUM_TAGS];
    input logic [TAG_W-1:0]         tag_next  [NUM_TAGS];
    input logic [NUM_IDS-1:0]       id_busy;
    input logic [TAG_W-1:0]         id_head   [NUM_IDS];
    input logic [TAG_W-1:0]         id_tail   [NUM_IDS];
    input logic [BURST_BEATS_W-1:0] id_beat   [NUM_IDS];

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    wire take_ctl   = sched_ctl_valid && rdq_ctl_ready;
    wire take_burst = rob_burst_valid && rdq_burst_ready;

    // Request shapes of emp_sched and emp_rob
    always_comb begin
        if (take_ctl) begin
            assume (sched_ctl_beats >= 1 && sched_ctl_beats <= MAX_CTL_BEATS);
        end
        if (take_burst) begin
            assume (rob_burst_beats >= 1 && rob_burst_beats <= MAX_ROW_LINES);
        end
    end

    wire beat = axi_rvalid && axi_rready;

    // Tag records written at issue
    logic [NUM_TAGS-1:0]   in_use;
    logic [AXI_ID_W-1:0]   rec_id    [NUM_TAGS];
    logic [1:0]            rec_class [NUM_TAGS];
    logic [STAGE_ID_W-1:0] rec_dest  [NUM_TAGS];
    logic [SEQ_W-1:0]      rec_seq   [NUM_TAGS];
    logic                  rec_queued [NUM_TAGS];
    logic [TAG_W-1:0]      rec_prev  [NUM_TAGS];
    logic [SEQ_W-1:0]      issue_seq [NUM_IDS];
    logic [SEQ_W-1:0]      retire_seq [NUM_IDS];
    logic [BURST_BEATS_W-1:0] beat_count [NUM_IDS];

    wire [1:0] take_class = !take_ctl ? CLASS_ROB :
                            (sched_ctl_dest == DEST_DESC) ? CLASS_DESC : CLASS_STAGE;

    always_ff @(posedge clk) begin
        if (take) begin
            rec_id[next_tag]    <= take_id;
            rec_class[next_tag] <= take_class;
            rec_dest[next_tag]  <= sched_ctl_dest_id;
            rec_seq[next_tag]   <= issue_seq[take_id];
            rec_queued[next_tag] <= issue_seq[take_id] != retire_seq[take_id];
            rec_prev[next_tag]   <= id_tail[take_id];
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            in_use <= '0;
            for (int i = 0; i < NUM_IDS; i++) begin
                issue_seq[i]  <= '0;
                retire_seq[i] <= '0;
                beat_count[i] <= '0;
            end
        end else begin
            if (rdq_tag_free_valid) begin
                in_use[free_tag] <= 1'b0;
            end
            if (take) begin
                in_use[next_tag]   <= 1'b1;
                issue_seq[take_id] <= issue_seq[take_id] + 1'b1;
            end
            if (beat) begin
                beat_count[axi_rid] <= axi_rlast ? '0 : beat_count[axi_rid] + 1'b1;
                if (axi_rlast) begin
                    retire_seq[axi_rid] <= retire_seq[axi_rid] + 1'b1;
                end
            end
        end
    end

    // What the beat of the previous cycle must reach
    logic                     exp_valid;
    logic [AXI_ID_W-1:0]      exp_id;
    logic [SEQ_W-1:0]         exp_seq;
    logic [BURST_BEATS_W-1:0] exp_beat;
    logic                     exp_last;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            exp_valid <= 1'b0;
        end else begin
            exp_valid <= beat;
        end
    end

    always_ff @(posedge clk) begin
        if (beat) begin
            exp_id   <= axi_rid;
            exp_seq  <= retire_seq[axi_rid];
            exp_beat <= beat_count[axi_rid];
            exp_last <= axi_rlast;
        end
    end

    wire [AXI_ID_W-1:0]   got_id = rec_id[free_tag];
    wire [SEQ_W-1:0]      got_seq = rec_seq[free_tag];
    wire                  got_queued = rec_queued[free_tag];
    wire [1:0]            got_class = rec_class[free_tag];
    wire [STAGE_ID_W-1:0] got_dest = rec_dest[free_tag];
    wire [STAGE_ID_W-1:0] got_line = got_dest + {{(STAGE_ID_W-BURST_BEATS_W){1'b0}}, exp_beat};

    // Memory: R beats only for IDs with a read accepted on AR and not yet
    // finished. RLAST is free, because nothing here depends on the burst
    // length, and ARREADY is free.
    logic [SEQ_W-1:0] ar_seq [NUM_IDS];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (int i = 0; i < NUM_IDS; i++) begin
                ar_seq[i] <= '0;
            end
        end else if (axi_arvalid && axi_arready) begin
            ar_seq[axi_arid] <= ar_seq[axi_arid] + 1'b1;
        end
    end

    always_comb begin
        if (beat) begin
            assume (ar_seq[axi_rid] != retire_seq[axi_rid]);
        end
    end

    // Requests waiting in AR and the skid entry, in take order
    logic [1:0]           pend_count;
    logic [AXI_ID_W-1:0]  pend_id_ar;
    logic [AXI_LEN_W-1:0] pend_len_ar;
    logic [AXI_ID_W-1:0]  pend_id_skid;
    logic [AXI_LEN_W-1:0] pend_len_skid;

    wire                 ar_leave = axi_arvalid && axi_arready;
    wire                 take_to_ar = take && (pend_count == 2'd0 || (pend_count == 2'd1 && ar_leave));
    wire [AXI_LEN_W-1:0] take_len = take_ctl ? {{(AXI_LEN_W-CTL_BEATS_W){1'b0}}, sched_ctl_beats} - 1'b1 :
                                               {{(AXI_LEN_W-BURST_BEATS_W){1'b0}}, rob_burst_beats} - 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pend_count <= '0;
        end else begin
            if (take_to_ar) begin
                pend_id_ar  <= take_id;
                pend_len_ar <= take_len;
            end else if (ar_leave) begin
                pend_id_ar  <= pend_id_skid;
                pend_len_ar <= pend_len_skid;
            end
            if (take && !take_to_ar) begin
                pend_id_skid  <= take_id;
                pend_len_skid <= take_len;
            end
            pend_count <= pend_count + {1'b0, take} - {1'b0, ar_leave};
        end
    end

    // Ready comes with room, and requests leave AR in take order
    a_ready_room: assert property (@(posedge clk) disable iff (!rst_n)
        !(rdq_ctl_ready || rdq_burst_ready) || (next_valid && !ar_skid_valid));
    a_ar_count: assert property (@(posedge clk) disable iff (!rst_n)
        pend_count == {1'b0, axi_arvalid} + {1'b0, ar_skid_valid});
    a_ar_order: assert property (@(posedge clk) disable iff (!rst_n)
        !axi_arvalid || (axi_arid == pend_id_ar && axi_arlen == pend_len_ar));

    // Ownership
    a_tag_unused: assert property (@(posedge clk) disable iff (!rst_n)
        !take || !in_use[next_tag]);
    a_free_in_use: assert property (@(posedge clk) disable iff (!rst_n)
        !rdq_tag_free_valid || in_use[free_tag]);
    a_free_at_last: assert property (@(posedge clk) disable iff (!rst_n)
        rdq_tag_free_valid == (exp_valid && exp_last));

    // Order: the beat went to the oldest tag of its ID
    a_beat_owner: assert property (@(posedge clk) disable iff (!rst_n)
        !exp_valid || (in_use[free_tag] && got_id == exp_id && got_seq == exp_seq));

    // Destination recorded for the tag
    a_route_class: assert property (@(posedge clk) disable iff (!rst_n)
        rdq_desc_valid == (exp_valid && got_class == CLASS_DESC) &&
        rdq_stage_valid == (exp_valid && got_class == CLASS_STAGE) &&
        rdq_rob_valid == (exp_valid && got_class == CLASS_ROB));
    a_route_desc: assert property (@(posedge clk) disable iff (!rst_n)
        !rdq_desc_valid || rdq_desc_dslot == got_dest[DSLOT_W-1:0]);
    a_route_stage: assert property (@(posedge clk) disable iff (!rst_n)
        !rdq_stage_valid || rdq_stage_line == got_line);
    a_route_rob: assert property (@(posedge clk) disable iff (!rst_n)
        !rdq_rob_valid || (rdq_rob_tag == free_tag && rdq_rob_last == exp_last));

    // A second burst on an ID, issued behind the first or as its last beat
    // arrives, and routed
    c_second_burst: cover property (@(posedge clk) disable iff (!rst_n)
        exp_valid && exp_seq != '0);
    c_second_queued: cover property (@(posedge clk) disable iff (!rst_n)
        exp_valid && exp_seq != '0 && got_queued);
    c_take_at_pop: cover property (@(posedge clk) disable iff (!rst_n)
        take && beat && axi_rlast && axi_rid == take_id);

    // A request that waited in the skid entry moves into AR
    c_skid_drain: cover property (@(posedge clk) disable iff (!rst_n)
        ar_skid_valid && axi_arready);

    // Invariants that make the properties inductive. Every tag in use is in
    // the list of its ID at its place in issue order, or is the one whose
    // free is reported in this cycle. The first and last places hold the
    // head and tail, and every other place is the link of the tag issued
    // before it on the ID, so no two tags share a place. The full-size BMC
    // is built without them, because at 256 tags they make every step many
    // times slower.
    localparam LEMMAS = (NUM_TAGS <= 16);

    genvar t;
    genvar i;
    generate
        if (LEMMAS) begin : g_lemmas
            for (t = 0; t < NUM_TAGS; t = t + 1) begin : g_tag_inv
                wire [AXI_ID_W-1:0]   owner       = rec_id[t];
                wire [SEQ_W-1:0]      order       = rec_seq[t];
                wire [SEQ_W-1:0]      place       = order - retire_seq[owner];
                wire [SEQ_W-1:0]      length      = issue_seq[owner] - retire_seq[owner];
                wire                  leaving     = rdq_tag_free_valid && free_tag == t;
                wire                  listed      = in_use[t] && !leaving;
                wire [1:0]            class_kept  = tag_class[t];
                wire [1:0]            class_rec   = rec_class[t];
                wire [STAGE_ID_W-1:0] dest_kept   = tag_dest[t];
                wire [STAGE_ID_W-1:0] dest_rec    = rec_dest[t];
                wire [TAG_W-1:0]      link        = tag_next[t];
                wire                  link_in_use = in_use[link];
                wire [AXI_ID_W-1:0]   link_owner  = rec_id[link];
                wire [SEQ_W-1:0]      link_order  = rec_seq[link];
                wire [TAG_W-1:0]      prev        = rec_prev[t];
                wire                  prev_in_use = in_use[prev];
                wire [TAG_W-1:0]      prev_link   = tag_next[prev];
                wire [AXI_ID_W-1:0]   prev_owner  = rec_id[prev];
                wire [SEQ_W-1:0]      prev_order  = rec_seq[prev];
                wire [TAG_W-1:0]      owner_head  = id_head[owner];
                wire [TAG_W-1:0]      owner_tail  = id_tail[owner];

                l_free_map: assert property (@(posedge clk) disable iff (!rst_n)
                    in_use[t] == (!tag_free[t] && !(next_valid && next_tag == t)));
                l_listed: assert property (@(posedge clk) disable iff (!rst_n)
                    !in_use[t] || (leaving ? place == '1 : place < length));
                l_record: assert property (@(posedge clk) disable iff (!rst_n)
                    !in_use[t] || (class_kept == class_rec && dest_kept == dest_rec));
                l_link: assert property (@(posedge clk) disable iff (!rst_n)
                    !(listed && place + 1'b1 < length) ||
                    (link_in_use && link_owner == owner && link_order == order + 1'b1));
                l_first: assert property (@(posedge clk) disable iff (!rst_n)
                    !(listed && place == '0) || owner_head == t);
                l_last: assert property (@(posedge clk) disable iff (!rst_n)
                    !(listed && place + 1'b1 == length) || owner_tail == t);
                l_prev: assert property (@(posedge clk) disable iff (!rst_n)
                    !(listed && place != '0) ||
                    (prev_in_use && prev_link == t && prev_owner == owner && prev_order + 1'b1 == order));
            end

            for (i = 0; i < NUM_IDS; i = i + 1) begin : g_id_inv
                wire [SEQ_W-1:0]         length      = issue_seq[i] - retire_seq[i];
                wire [TAG_W-1:0]         head        = id_head[i];
                wire [TAG_W-1:0]         tail        = id_tail[i];
                wire                     head_in_use = in_use[head];
                wire                     tail_in_use = in_use[tail];
                wire [AXI_ID_W-1:0]      head_owner  = rec_id[head];
                wire [AXI_ID_W-1:0]      tail_owner  = rec_id[tail];
                wire [SEQ_W-1:0]         head_order  = rec_seq[head];
                wire [SEQ_W-1:0]         tail_order  = rec_seq[tail];
                wire [BURST_BEATS_W-1:0] beat_kept   = id_beat[i];
                wire [SEQ_W-1:0]         sent        = ar_seq[i] - retire_seq[i];
                wire [1:0]               waiting     = {1'b0, axi_arvalid && axi_arid == i} +
                                                       {1'b0, ar_skid_valid && ar_skid_id == i};

                l_length: assert property (@(posedge clk) disable iff (!rst_n)
                    length <= NUM_TAGS && sent <= length && length - sent == waiting);
                l_busy: assert property (@(posedge clk) disable iff (!rst_n)
                    id_busy[i] == (length != '0));
                l_head: assert property (@(posedge clk) disable iff (!rst_n)
                    !id_busy[i] || (head_in_use && head_owner == i && head_order == retire_seq[i]));
                l_tail: assert property (@(posedge clk) disable iff (!rst_n)
                    !id_busy[i] || (tail_in_use && tail_owner == i && tail_order == issue_seq[i] - 1'b1));
                l_beat: assert property (@(posedge clk) disable iff (!rst_n)
                    beat_kept == beat_count[i]);
            end

            l_next_reserved: assert property (@(posedge clk) disable iff (!rst_n)
                !next_valid || !tag_free[next_tag]);
            l_skid_behind: assert property (@(posedge clk) disable iff (!rst_n)
                !ar_skid_valid || axi_arvalid);
            l_skid_order: assert property (@(posedge clk) disable iff (!rst_n)
                !ar_skid_valid || (ar_skid_id == pend_id_skid && ar_skid_len == pend_len_skid));
        end
    endgenerate

endmodule

bind emp_rdq emp_rdq_fv u_rdq_fv (
    .clk               (clk),
    .rst_n             (rst_n),
    .sched_ctl_valid   (sched_ctl_valid),
    .sched_ctl_beats   (sched_ctl_beats),
    .sched_ctl_dest    (sched_ctl_dest),
    .sched_ctl_dest_id (sched_ctl_dest_id),
    .rdq_ctl_ready     (rdq_ctl_ready),
    .rob_burst_valid   (rob_burst_valid),
    .rob_burst_beats   (rob_burst_beats),
    .rdq_burst_ready   (rdq_burst_ready),
    .axi_arid          (axi_arid),
    .axi_arlen         (axi_arlen),
    .axi_arvalid       (axi_arvalid),
    .axi_arready       (axi_arready),
    .axi_rid           (axi_rid),
    .axi_rlast         (axi_rlast),
    .axi_rvalid        (axi_rvalid),
    .axi_rready        (axi_rready),
    .rdq_desc_valid    (rdq_desc_valid),
    .rdq_desc_dslot    (rdq_desc_dslot),
    .rdq_stage_valid   (rdq_stage_valid),
    .rdq_stage_line    (rdq_stage_line),
    .rdq_rob_valid     (rdq_rob_valid),
    .rdq_rob_tag       (rdq_rob_tag),
    .rdq_rob_last      (rdq_rob_last),
    .rdq_tag_free_valid(rdq_tag_free_valid),
    .take              (take),
    .take_id           (take_id),
    .next_tag          (next_tag),
    .free_tag          (free_tag),
    .tag_free          (tag_free),
    .next_valid        (next_valid),
    .ar_skid_valid     (ar_skid_valid),
    .ar_skid_id        (ar_skid_id),
    .ar_skid_len       (ar_skid_len),
    .tag_class         (tag_class),
    .tag_dest          (tag_dest),
    .tag_next          (tag_next),
    .id_busy           (id_busy),
    .id_head           (id_head),
    .id_tail           (id_tail),
    .id_beat           (id_beat)
);
