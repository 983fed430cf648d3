// AXI read queue. Control grants and row bursts each take a tag from a free
// bitmap and leave on AR with ARID {domain, sub}, where the sub is a per-domain
// rotating count (rows in subs 0 to 3, control reads in subs 4 to 7, so short
// control reads never queue behind long rows). Each ID keeps a linked list of
// its tags in issue order, and an R beat belongs to the head tag of its ID.
// Beats are routed to their destination one cycle after they are accepted.
// A request waits in the AR register or in a skid entry behind it. Both ready
// outputs come from flops and depend on neither ARREADY nor a valid.
module emp_rdq (
    clk,
    rst_n,
    sched_ctl_valid,
    rdq_ctl_ready,
    sched_ctl_domain,
    sched_ctl_addr,
    sched_ctl_beats,
    sched_ctl_dest,
    sched_ctl_dest_id,
    rob_burst_valid,
    rdq_burst_ready,
    rob_burst_domain,
    rob_burst_addr,
    rob_burst_beats,
    rdq_burst_tag,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    rdq_r_data,
    rdq_r_err,
    rdq_desc_valid,
    rdq_desc_dslot,
    rdq_stage_valid,
    rdq_stage_line,
    rdq_rob_valid,
    rdq_rob_tag,
    rdq_rob_last,
    rdq_tag_free_valid,
    rdq_tag_free_domain
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Control read grants
    input wire sched_ctl_valid;
    output wire rdq_ctl_ready;
    input wire [DOMAIN_W-1:0] sched_ctl_domain;
    input wire [ADDR_W-1:0] sched_ctl_addr;
    input wire [CTL_BEATS_W-1:0] sched_ctl_beats;
    input wire [DEST_W-1:0] sched_ctl_dest;
    input wire [STAGE_ID_W-1:0] sched_ctl_dest_id;

    // Row bursts
    input wire rob_burst_valid;
    output wire rdq_burst_ready;
    input wire [DOMAIN_W-1:0] rob_burst_domain;
    input wire [ADDR_W-1:0] rob_burst_addr;
    input wire [BURST_BEATS_W-1:0] rob_burst_beats;
    output wire [TAG_W-1:0] rdq_burst_tag;

    // AXI read address
    output reg [AXI_ID_W-1:0] axi_arid;
    output reg [ADDR_W-1:0] axi_araddr;
    output reg [AXI_LEN_W-1:0] axi_arlen;
    output wire [2:0] axi_arsize;
    output wire [1:0] axi_arburst;
    output wire axi_arlock;
    output wire [3:0] axi_arcache;
    output wire [2:0] axi_arprot;
    output reg axi_arvalid;
    input wire axi_arready;

    // AXI read data
    input wire [AXI_ID_W-1:0] axi_rid;
    input wire [AXI_DATA_W-1:0] axi_rdata;
    input wire [1:0] axi_rresp;
    input wire axi_rlast;
    input wire axi_rvalid;
    output reg axi_rready;

    // Routed beats
    output reg [LINE_BITS-1:0] rdq_r_data;
    output reg rdq_r_err;
    output reg rdq_desc_valid;
    output reg [DSLOT_W-1:0] rdq_desc_dslot;
    output reg rdq_stage_valid;
    output reg [STAGE_ID_W-1:0] rdq_stage_line;
    output reg rdq_rob_valid;
    output reg [TAG_W-1:0] rdq_rob_tag;
    output reg rdq_rob_last;
    output reg rdq_tag_free_valid;
    output reg [DOMAIN_W-1:0] rdq_tag_free_domain;

    localparam NUM_IDS = NUM_DOMAINS << AXI_SUB_W;
    localparam ROT_W = AXI_SUB_W - 1;
    localparam CLASS_W = 2;
    localparam BEAT_CNT_W = BURST_BEATS_W;

    // Destination classes kept per tag
    localparam [CLASS_W-1:0] CLASS_DESC = 2'd0;
    localparam [CLASS_W-1:0] CLASS_STAGE = 2'd1;
    localparam [CLASS_W-1:0] CLASS_ROB = 2'd2;

    assign axi_arsize  = AXI_SIZE_64B;
    assign axi_arburst = AXI_BURST_INCR;
    assign axi_arlock  = 1'b0;
    assign axi_arcache = AXI_CACHE_DEFAULT;
    assign axi_arprot  = AXI_PROT_DEFAULT;

    // Tag prefetch from the free bitmap
    reg  [NUM_TAGS-1:0] tag_free;
    reg                 next_valid;
    reg  [TAG_W-1:0]    next_tag;
    wire [NUM_TAGS-1:0] lowest_free = tag_free & (~tag_free + 1'b1);
    wire [TAG_W-1:0]    lowest_index;
    reg  [TAG_W-1:0]    free_tag;

    // Index of the one-hot lowest free tag, one OR tree per bit
    genvar index_bit;
    genvar tag;
    generate
        for (index_bit = 0; index_bit < TAG_W; index_bit = index_bit + 1) begin : g_index
            wire [NUM_TAGS-1:0] with_bit;

            for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin : g_tag
                localparam [TAG_W-1:0] TAG_ID = tag;

                assign with_bit[tag] = lowest_free[tag] && TAG_ID[index_bit];
            end

            assign lowest_index[index_bit] = |with_bit;
        end
    endgenerate

    // Request choice. The side that may take next is picked a cycle ahead
    // from the requests still waiting, alternating when both wait, so a
    // request that arrives while the other side holds the pick waits a cycle.
    reg  ctl_pick;
    reg  ar_skid_valid;
    wire can_take    = !ar_skid_valid && next_valid;
    wire take_ctl    = sched_ctl_valid && rdq_ctl_ready;
    wire take_burst  = rob_burst_valid && rdq_burst_ready;
    wire take        = take_ctl || take_burst;
    wire ctl_waits   = sched_ctl_valid && !take_ctl;
    wire burst_waits = rob_burst_valid && !take_burst;
    wire ctl_pick_next = (ctl_waits && burst_waits) ? (ctl_pick ^ take) : (ctl_waits || (ctl_pick && !burst_waits));

    assign rdq_ctl_ready   = can_take && ctl_pick;
    assign rdq_burst_ready = can_take && !ctl_pick;
    assign rdq_burst_tag   = next_tag;

    wire [DOMAIN_W-1:0]  take_domain = take_ctl ? sched_ctl_domain : rob_burst_domain;
    wire [ADDR_W-1:0]    take_addr = take_ctl ? sched_ctl_addr : rob_burst_addr;
    wire [AXI_LEN_W-1:0] take_len = take_ctl ?
                                    {{(AXI_LEN_W-CTL_BEATS_W){1'b0}}, sched_ctl_beats} - 1'b1 :
                                    {{(AXI_LEN_W-BURST_BEATS_W){1'b0}}, rob_burst_beats} - 1'b1;
    wire [CLASS_W-1:0]   take_class = !take_ctl ? CLASS_ROB :
                                      (sched_ctl_dest == DEST_DESC) ? CLASS_DESC : CLASS_STAGE;

    // Bursts start on a line, whatever the row offset
    wire unused_offset = |take_addr[LINE_OFS_W-1:0];

    // Sub-ID rotation per domain
    reg  [NUM_DOMAINS*ROT_W-1:0] row_rot;
    reg  [NUM_DOMAINS*ROT_W-1:0] ctl_rot;
    wire [ROT_W-1:0]     take_ctl_rot = ctl_rot[take_domain*ROT_W +: ROT_W];
    wire [ROT_W-1:0]     take_row_rot = row_rot[take_domain*ROT_W +: ROT_W];
    wire [AXI_SUB_W-1:0] take_sub = take_ctl ? {1'b1, take_ctl_rot} : {1'b0, take_row_rot};
    wire [AXI_ID_W-1:0]  take_id = {take_domain, take_sub};

    // The bitmap takes a tag back only once its free is reported, so the
    // tag cannot be handed out again before the last beat has been routed.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            tag_free   <= {NUM_TAGS{1'b1}};
            next_valid <= 1'b0;
            next_tag   <= {TAG_W{1'b0}};
            ctl_pick   <= 1'b1;
            row_rot    <= {NUM_DOMAINS*ROT_W{1'b0}};
            ctl_rot    <= {NUM_DOMAINS*ROT_W{1'b0}};
        end else begin
            if (!next_valid || take) begin
                next_valid <= |tag_free;
                next_tag   <= lowest_index;
                if (|tag_free) begin
                    tag_free[lowest_index] <= 1'b0;
                end
            end
            if (rdq_tag_free_valid) begin
                tag_free[free_tag] <= 1'b1;
            end
            ctl_pick <= ctl_pick_next;
            if (take_ctl) begin
                ctl_rot[take_domain*ROT_W+:ROT_W] <= take_ctl_rot + 1'b1;
            end else if (take_burst) begin
                row_rot[take_domain*ROT_W+:ROT_W] <= take_row_rot + 1'b1;
            end
        end
    end

    // AR register and skid entry. A take goes straight to AR when AR is empty
    // or leaving, and into the skid entry otherwise. The skid entry is only
    // filled while it is empty and drains into AR first, so requests leave in
    // take order.
    reg  [AXI_ID_W-1:0]  ar_skid_id;
    reg  [ADDR_W-1:0]    ar_skid_addr;
    reg  [AXI_LEN_W-1:0] ar_skid_len;
    wire                 ar_from_skid = ar_skid_valid && axi_arready;
    wire                 ar_from_take = take && (!axi_arvalid || axi_arready);
    wire [ADDR_W-1:0]    take_line_addr = {take_addr[ADDR_W-1:LINE_OFS_W], {LINE_OFS_W{1'b0}}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            axi_arvalid   <= 1'b0;
            ar_skid_valid <= 1'b0;
        end else begin
            axi_arvalid   <= ar_skid_valid || take || (axi_arvalid && !axi_arready);
            ar_skid_valid <= ar_skid_valid ? !axi_arready : (take && axi_arvalid && !axi_arready);
        end
    end

    // The AR payload is reset so that the port is known before the first request
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            axi_arid   <= {AXI_ID_W{1'b0}};
            axi_araddr <= {ADDR_W{1'b0}};
            axi_arlen  <= {AXI_LEN_W{1'b0}};
        end else if (ar_from_skid) begin
            axi_arid   <= ar_skid_id;
            axi_araddr <= ar_skid_addr;
            axi_arlen  <= ar_skid_len;
        end else if (ar_from_take) begin
            axi_arid   <= take_id;
            axi_araddr <= take_line_addr;
            axi_arlen  <= take_len;
        end
    end

    always @(posedge clk) begin
        if (take) begin
            ar_skid_id   <= take_id;
            ar_skid_addr <= take_line_addr;
            ar_skid_len  <= take_len;
        end
    end

    // Per-ID tag lists and beat counts
    reg  [CLASS_W-1:0]    tag_class [0:NUM_TAGS-1];
    reg  [STAGE_ID_W-1:0] tag_dest  [0:NUM_TAGS-1];
    reg  [TAG_W-1:0]      tag_next  [0:NUM_TAGS-1];
    wire [NUM_IDS-1:0]    id_busy;
    wire [TAG_W-1:0]      id_head   [0:NUM_IDS-1];
    wire [TAG_W-1:0]      id_tail   [0:NUM_IDS-1];
    wire [BEAT_CNT_W-1:0] id_beat   [0:NUM_IDS-1];

    wire                  beat = axi_rvalid && axi_rready;
    wire                  pop = beat && axi_rlast;
    wire [TAG_W-1:0]      beat_tag = id_head[axi_rid];
    wire                  beat_single = (id_head[axi_rid] == id_tail[axi_rid]);
    wire                  take_single = (id_head[take_id] == id_tail[take_id]);
    wire                  take_fresh = !id_busy[take_id] ||
                                       (pop && (axi_rid == take_id) && take_single);
    wire [TAG_W-1:0]      pop_next = tag_next[beat_tag];

    always @(posedge clk) begin
        if (take) begin
            tag_class[next_tag] <= take_class;
            tag_dest[next_tag]  <= sched_ctl_dest_id;
            if (!take_fresh) begin
                tag_next[id_tail[take_id]] <= next_tag;
            end
        end
    end

    // One list per ID, the push after the pop so it wins when both hit
    genvar id;
    generate
        for (id = 0; id < NUM_IDS; id = id + 1) begin : g_id
            localparam [AXI_ID_W-1:0] ID_VALUE = id;

            wire                  beat_here = beat && (axi_rid == ID_VALUE);
            wire                  take_here = take && (take_id == ID_VALUE);
            reg                   busy;
            reg  [TAG_W-1:0]      head;
            reg  [TAG_W-1:0]      tail;
            reg  [BEAT_CNT_W-1:0] count;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    busy  <= 1'b0;
                    head  <= {TAG_W{1'b0}};
                    tail  <= {TAG_W{1'b0}};
                    count <= {BEAT_CNT_W{1'b0}};
                end else begin
                    if (beat_here) begin
                        count <= axi_rlast ? {BEAT_CNT_W{1'b0}} : count + 1'b1;
                    end
                    if (beat_here && axi_rlast) begin
                        if (beat_single) begin
                            busy <= 1'b0;
                        end else begin
                            head <= pop_next;
                        end
                    end
                    if (take_here) begin
                        busy <= 1'b1;
                        tail <= next_tag;
                        if (take_fresh) begin
                            head <= next_tag;
                        end
                    end
                end
            end

            assign id_busy[id] = busy;
            assign id_head[id] = head;
            assign id_tail[id] = tail;
            assign id_beat[id] = count;
        end
    endgenerate

    // R routing
    wire [CLASS_W-1:0]    beat_class = tag_class[beat_tag];
    wire [STAGE_ID_W-1:0] beat_dest = tag_dest[beat_tag];
    wire [STAGE_ID_W-1:0] beat_line = beat_dest +
                                      {{(STAGE_ID_W-BEAT_CNT_W){1'b0}}, id_beat[axi_rid]};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            axi_rready         <= 1'b0;
            rdq_desc_valid     <= 1'b0;
            rdq_stage_valid    <= 1'b0;
            rdq_rob_valid      <= 1'b0;
            rdq_tag_free_valid <= 1'b0;
            rdq_tag_free_domain <= {DOMAIN_W{1'b0}};
        end else begin
            axi_rready         <= 1'b1;
            rdq_desc_valid     <= beat && (beat_class == CLASS_DESC);
            rdq_stage_valid    <= beat && (beat_class == CLASS_STAGE);
            rdq_rob_valid      <= beat && (beat_class == CLASS_ROB);
            rdq_tag_free_valid <= pop;
            if (beat) begin
                rdq_tag_free_domain <= axi_rid[AXI_ID_W-1:AXI_SUB_W];
            end
        end
    end

    always @(posedge clk) begin
        if (beat) begin
            rdq_r_data          <= axi_rdata;
            rdq_r_err           <= (axi_rresp == AXI_RESP_SLVERR) || (axi_rresp == AXI_RESP_DECERR);
            rdq_desc_dslot      <= beat_dest[DSLOT_W-1:0];
            rdq_stage_line      <= beat_line;
            rdq_rob_tag         <= beat_tag;
            rdq_rob_last        <= axi_rlast;
            free_tag            <= beat_tag;
        end
    end

endmodule
