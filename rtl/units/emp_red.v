// Reduction unit: 32 FP32 lanes accumulate row chunks into four partials per
// domain context, and the finisher combines them per bag. Every row, final or
// not, is accumulated, and a bag claims one of the two finish slots only once
// its last chunk has been accepted, so a slot is never held waiting on input.
// The bag's partials then reach the slot two ways: chunks still in the lanes
// at the claim are written straight from the adder output, and the rest are
// copied from the accumulator banks in cycles the lanes leave a bank's read
// port free.
module emp_red (
    clk,
    rst_n,
    deq_chunk_valid,
    red_chunk_ready,
    deq_chunk_data,
    deq_chunk_meta,
    deq_chunk_index,
    deq_chunk_last,
    red_out_valid,
    wr_out_ready,
    red_out_data,
    red_out_group,
    red_out_last,
    red_out_meta
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Chunks from emp_deq
    input wire deq_chunk_valid;
    output wire red_chunk_ready;
    input wire [CHUNK_W-1:0] deq_chunk_data;
    input wire [RM_W-1:0] deq_chunk_meta;
    input wire [CHUNK_ID_W-1:0] deq_chunk_index;
    input wire deq_chunk_last;

    // Finished groups to emp_wr
    output wire red_out_valid;
    input wire wr_out_ready;
    output wire [FIN_W-1:0] red_out_data;
    output wire [FIN_GROUP_W-1:0] red_out_group;
    output wire red_out_last;
    output wire [RM_W-1:0] red_out_meta;

    localparam FIN_SLOTS = 2;
    localparam ACC_ADDR_W = DOMAIN_W + CHUNK_ID_W;
    localparam FWD_ADDR_W = 2 + ACC_ADDR_W;
    localparam BUF_ADDR_W = 1 + CHUNK_ID_W;
    localparam FIN_SUBS = CHUNK_W / FIN_W;
    localparam BUF_BANKS = PARTIALS * FIN_SUBS;
    localparam PTR_W = CHUNK_ID_W + 1;
    localparam EVENT_DEPTH = 8;
    localparam EVENT_CNT_W = 4;
    localparam SEQ_W = 3;
    localparam CLAIM_W = DOMAIN_W + SEQ_W + PARTIALS + CHUNK_ID_W;
    localparam ADD_LAT = 4;
    localparam OUT = ADD_LAT + 1;

    // ZERO expansion
    // A ZERO row may arrive as one item. We replay it up to the row's last
    // chunk, holding off the input meanwhile. Every element of a ZERO row is
    // emp_deq's weighted +0, so each replayed lane takes the item's lane 0
    // (lanes past the row's end too, which are never read out).
    reg                  expand_active;
    reg [CHUNK_ID_W-1:0] expand_index;
    reg [RM_W-1:0]       expand_meta;
    reg [FP_W-1:0]       expand_value;

    wire                  in_valid = expand_active || deq_chunk_valid;
    wire [RM_W-1:0]       in_meta  = expand_active ? expand_meta : deq_chunk_meta;
    wire [CHUNK_ID_W-1:0] in_index = expand_active ? expand_index : deq_chunk_index;

    wire [KIND_W-1:0]   in_kind   = in_meta[RM_KIND_LSB +: KIND_W];
    wire [DOMAIN_W-1:0] in_domain = in_meta[RM_DOMAIN_LSB +: DOMAIN_W];
    wire [LEN_W-1:0]    in_len    = in_meta[RM_LEN_LSB +: LEN_W];
    wire [1:0]          in_part   = in_meta[RM_PART_LSB +: 2];
    wire                in_first  = in_meta[RM_FIRST_BIT];
    wire                in_bag_last = in_meta[RM_LAST_BIT];
    wire [DIM_W-1:0]    in_dim    = in_meta[RM_DIM_LSB +: DIM_W];
    wire [MODE_W-1:0]   in_mode   = in_meta[RM_MODE_LSB +: MODE_W];

    wire [DIM_W-1:0]      dim_last   = in_dim - 1'b1;
    wire [CHUNK_ID_W-1:0] last_chunk = dim_last[DIM_W-2:DIM_W-1-CHUNK_ID_W];
    wire                  dim_bits_unused = ^{dim_last[DIM_W-1], dim_last[DIM_W-2-CHUNK_ID_W:0]};

    wire in_zero_row = (in_kind == KIND_ZERO);
    wire in_row      = (in_kind == KIND_ROW) || in_zero_row;
    wire zero_short  = !expand_active && in_zero_row && deq_chunk_last && (deq_chunk_index != last_chunk);
    wire in_last     = expand_active ? (expand_index == last_chunk) : (deq_chunk_last && !zero_short);
    wire [CHUNK_W-1:0] in_data = expand_active ? {LANES{expand_value}} : deq_chunk_data;

    // Domain contexts
    wire [LEN_W-1:0]       rows_left [0:NUM_DOMAINS-1];
    wire [NUM_DOMAINS-1:0] row_final;
    wire [NUM_DOMAINS-1:0] claim_wait;

    // Bag count per domain
    // Bags of one domain seen together in the lane stages are at most four
    // apart, so three bits tell them apart.
    wire [SEQ_W-1:0]       bag_seq   [0:NUM_DOMAINS-1];

    // Position bookkeeping
    wire             bag_start = in_row && in_first && (in_part == 2'd0);
    wire             row_start = in_row && (in_index == {CHUNK_ID_W{1'b0}});
    wire [LEN_W-1:0] remaining = bag_start ? in_len : rows_left[in_domain];
    wire             is_final  = row_start ? (remaining <= PARTIALS[LEN_W-1:0]) : row_final[in_domain];
    wire             bag_begin = bag_start && row_start;
    wire [SEQ_W-1:0] in_seq    = bag_seq[in_domain] + {{(SEQ_W-1){1'b0}}, bag_begin};
    wire             bag_done  = in_row && in_bag_last && in_last;

    // Partials a bag wrote follow from its length
    wire [PARTIALS-1:0] in_written;

    genvar part;
    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_written
            assign in_written[part] = (in_len > part);
        end
    endgenerate

    // Finish slots
    reg  [FIN_SLOTS-1:0] slot_claimed;
    reg  [DOMAIN_W-1:0]  slot_domain  [0:FIN_SLOTS-1];
    reg  [PARTIALS-1:0]  slot_written [0:FIN_SLOTS-1];
    wire [PTR_W-1:0]     copy_ptr     [0:FIN_SLOTS*PARTIALS-1];
    wire [PTR_W-1:0]     copy_end     [0:FIN_SLOTS*PARTIALS-1];
    reg                  claim_ptr;
    reg                  free_ptr;
    wire                 fin_free_valid;
    wire                 slot_open = !slot_claimed[claim_ptr];

    // Copy arbitration, declared here for the input hazard
    wire [PARTIALS-1:0] copy_want  [0:FIN_SLOTS-1];
    wire [PARTIALS-1:0] copy_grant [0:FIN_SLOTS-1];

    // First rows overwrite a partial without reading it, so chunk c of row k
    // waits while the domain's previous bag still has partial k chunk c to
    // copy out of the bank. A copy read in the same cycle is early enough,
    // because the row reaches the bank five cycles later.
    wire [FIN_SLOTS-1:0] copy_hazard;
    genvar slot;
    generate
        for (slot = 0; slot < FIN_SLOTS; slot = slot + 1) begin : g_hazard
            wire [PTR_W-1:0] ptr   = copy_ptr[slot*PARTIALS+in_part];
            wire [PTR_W-1:0] limit = copy_end[slot*PARTIALS+in_part];
            wire [PTR_W-1:0] chunk = {1'b0, in_index};
            wire             now   = copy_grant[slot][in_part] && (ptr == chunk);

            assign copy_hazard[slot] = slot_claimed[slot] && (slot_domain[slot] == in_domain) &&
                                       (ptr <= chunk) && (chunk < limit) && !now;
        end
    endgenerate

    wire first_hazard = in_row && in_first && (claim_wait[in_domain] || (copy_hazard != {FIN_SLOTS{1'b0}}));

    // Acceptance, one item per cycle, nothing until the first cycle after reset
    reg                    running;
    reg  [EVENT_CNT_W-1:0] event_count;
    wire                   event_pop;
    wire                   event_item = !in_row || bag_done;
    wire                   event_ok   = (event_count < EVENT_DEPTH[EVENT_CNT_W-1:0]);
    wire                   accept_ok  = event_ok && !first_hazard;
    wire                   accept     = running && in_valid && accept_ok;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
        end else begin
            running <= 1'b1;
        end
    end

    assign red_chunk_ready = running && !expand_active && accept_ok;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            expand_active <= 1'b0;
            expand_index  <= {CHUNK_ID_W{1'b0}};
            event_count   <= {EVENT_CNT_W{1'b0}};
        end else begin
            if (accept && zero_short) begin
                expand_active <= 1'b1;
                expand_index  <= deq_chunk_index + 1'b1;
            end else if (accept && expand_active) begin
                expand_active <= !in_last;
                expand_index  <= expand_index + 1'b1;
            end
            if (accept && event_item && !event_pop) begin
                event_count <= event_count + 1'b1;
            end else if (event_pop && !(accept && event_item)) begin
                event_count <= event_count - 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (accept && zero_short) begin
            expand_meta  <= deq_chunk_meta;
            expand_value <= deq_chunk_data[FP_W-1:0];
        end
    end

    // Claim queue
    // A finished bag claims the next slot in the cycle its last chunk is
    // accepted, or queues in bag order until the finisher frees one. Bags of
    // all domains share the queue, so slots are claimed and freed in the
    // order the finisher sees their events.
    wire               claim_queue_valid;
    wire [CLAIM_W-1:0] claim_queue_head;
    wire               claim_ready_unused;
    wire [EVENT_CNT_W-1:0] claim_queue_count_unused;

    wire claim_direct = accept && bag_done && !claim_queue_valid && slot_open;
    wire claim_push   = accept && bag_done && !claim_direct;
    wire claim_pop    = claim_queue_valid && slot_open;
    wire claim        = claim_direct || claim_pop;

    emp_fifo #(
        .WIDTH(CLAIM_W),
        .DEPTH(EVENT_DEPTH),
        .CNT_W(EVENT_CNT_W)
    ) u_claim_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (claim_push),
        .in_ready (claim_ready_unused),
        .in_data  ({in_domain, in_seq, in_written, last_chunk}),
        .out_valid(claim_queue_valid),
        .out_ready(slot_open),
        .out_data (claim_queue_head),
        .count    (claim_queue_count_unused)
    );

    wire [DOMAIN_W-1:0]   queue_domain = claim_queue_head[CLAIM_W-1 -: DOMAIN_W];
    wire [SEQ_W-1:0]      queue_seq    = claim_queue_head[CLAIM_W-1-DOMAIN_W -: SEQ_W];
    wire [PARTIALS-1:0]   queue_written = claim_queue_head[CHUNK_ID_W +: PARTIALS];
    wire [CHUNK_ID_W-1:0] queue_last = claim_queue_head[CHUNK_ID_W-1:0];

    wire [DOMAIN_W-1:0]   claim_domain  = claim_direct ? in_domain : queue_domain;
    wire [SEQ_W-1:0]      claim_seq     = claim_direct ? in_seq : queue_seq;
    wire [PARTIALS-1:0]   claim_written = claim_direct ? in_written : queue_written;
    wire [CHUNK_ID_W-1:0] claim_last    = claim_direct ? last_chunk : queue_last;

    genvar domain;
    generate
        for (domain = 0; domain < NUM_DOMAINS; domain = domain + 1) begin : g_domain
            localparam [DOMAIN_W-1:0] DOMAIN_ID = domain;

            wire             here = (in_domain == DOMAIN_ID);
            reg  [LEN_W-1:0] left;
            reg  [SEQ_W-1:0] seq;
            reg              final_row;
            reg              wait_claim;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    left       <= {LEN_W{1'b0}};
                    seq        <= {SEQ_W{1'b0}};
                    final_row  <= 1'b0;
                    wait_claim <= 1'b0;
                end else begin
                    if (accept && row_start && here) begin
                        left      <= remaining - 1'b1;
                        final_row <= is_final;
                    end
                    if (accept && bag_begin && here) begin
                        seq <= in_seq;
                    end
                    if (claim_pop && (queue_domain == DOMAIN_ID)) begin
                        wait_claim <= 1'b0;
                    end
                    if (claim_push && here) begin
                        wait_claim <= 1'b1;
                    end
                end
            end

            assign rows_left[domain]  = left;
            assign bag_seq[domain]    = seq;
            assign row_final[domain]  = final_row;
            assign claim_wait[domain] = wait_claim;
        end
    endgenerate

    // Lane pipeline control, stage 1 is the adder input
    reg [OUT:1]          valid_s;
    reg                  row_s    [1:OUT];
    reg                  first_s  [1:OUT];
    reg                  max_s    [1:OUT];
    reg                  final_s  [1:OUT];
    reg [SEQ_W-1:0]      seq_s    [1:OUT];
    reg                  event_s  [1:OUT];
    reg [OUT:1]          direct_s;
    reg                  dslot_s  [1:OUT];
    reg [FWD_ADDR_W-1:0] addr_s   [1:OUT-1];
    reg [FWD_ADDR_W-1:0] result_addr;
    reg [RM_W-1:0]       meta_s   [1:OUT];
    reg [CHUNK_W-1:0]    data_s1;
    integer stage;

    // Chunks of the claiming bag still in the lanes go straight to the slot
    wire [OUT-1:0] claim_tag;

    genvar tap;
    generate
        for (tap = 1; tap < OUT; tap = tap + 1) begin : g_tag
            assign claim_tag[tap] = claim && valid_s[tap] && row_s[tap] && final_s[tap] && !direct_s[tap] &&
                                    (seq_s[tap] == claim_seq) &&
                                    (addr_s[tap][ACC_ADDR_W-1:CHUNK_ID_W] == claim_domain);
        end
    endgenerate

    assign claim_tag[0] = claim_direct;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s  <= {OUT{1'b0}};
            direct_s <= {OUT{1'b0}};
        end else begin
            valid_s  <= {valid_s[OUT-1:1], accept};
            direct_s <= {direct_s[OUT-1:1] | claim_tag[OUT-1:1], claim_tag[0]};
        end
    end

    always @(posedge clk) begin
        row_s[1]    <= in_row;
        first_s[1]  <= in_first;
        max_s[1]    <= (in_mode == MODE_MAX);
        final_s[1]  <= is_final;
        seq_s[1]    <= in_seq;
        event_s[1]  <= event_item;
        dslot_s[1]  <= claim_ptr;
        meta_s[1]   <= in_meta;
        data_s1     <= in_data;
        for (stage = 2; stage <= OUT; stage = stage + 1) begin
            row_s[stage]    <= row_s[stage-1];
            first_s[stage]  <= first_s[stage-1];
            max_s[stage]    <= max_s[stage-1];
            final_s[stage]  <= final_s[stage-1];
            seq_s[stage]    <= seq_s[stage-1];
            event_s[stage]  <= event_s[stage-1];
            dslot_s[stage]  <= claim_tag[stage-1] ? claim_ptr : dslot_s[stage-1];
            meta_s[stage]   <= meta_s[stage-1];
        end
    end

    // Address pipeline
    // The adder output stage is a plain reg, because keep holds it apart from
    // the bank write address copies only outside an array.
    integer step;

    (* keep *)
    always @(posedge clk) begin
        addr_s[1] <= {in_part, in_domain, in_index};
        for (step = 2; step < OUT; step = step + 1) begin
            addr_s[step] <= addr_s[step-1];
        end
        result_addr <= addr_s[OUT-1];
    end

    wire [1:0] part_out  = result_addr[FWD_ADDR_W-1:ACC_ADDR_W];
    wire [1:0] part_late = addr_s[OUT-1][FWD_ADDR_W-1:ACC_ADDR_W];

    // Copy range of the claiming bag
    // A written partial is copied from chunk 0 up to its first chunk still in
    // the lanes. The oldest tagged chunk of a partial is its lowest.
    wire [PTR_W-1:0] claim_end [0:PARTIALS-1];

    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_end
            localparam [1:0] PART_ID = part;
            reg [PTR_W-1:0] limit;
            integer i;

            always @(*) begin
                limit = claim_written[part] ? {1'b0, claim_last} + 1'b1 : {PTR_W{1'b0}};
                if (claim_tag[0] && (in_part == PART_ID)) begin
                    limit = {1'b0, in_index};
                end
                for (i = 1; i < OUT; i = i + 1) begin
                    if (claim_tag[i] && (addr_s[i][FWD_ADDR_W-1:ACC_ADDR_W] == PART_ID)) begin
                        limit = {1'b0, addr_s[i][CHUNK_ID_W-1:0]};
                    end
                end
            end

            assign claim_end[part] = limit;
        end
    endgenerate

    // Bank read ports
    // The lanes read at most one bank per cycle and always win it. A copy
    // also keeps off a bank whose partial gets a direct write in the cycle
    // its own write would land.
    wire [PARTIALS-1:0] lane_read;
    wire [PARTIALS-1:0] bank_busy;
    wire                direct_next = valid_s[OUT] && direct_s[OUT];
    wire                older = free_ptr;
    wire                newer = !free_ptr;

    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_port
            assign lane_read[part] = running && in_valid && event_ok && in_row && !in_first && (in_part == part);
            assign bank_busy[part] = lane_read[part] || (direct_next && (part_out == part));
        end
        for (slot = 0; slot < FIN_SLOTS; slot = slot + 1) begin : g_want
            for (part = 0; part < PARTIALS; part = part + 1) begin : g_part
                assign copy_want[slot][part] = slot_claimed[slot] &&
                                               (copy_ptr[slot*PARTIALS+part] < copy_end[slot*PARTIALS+part]);
            end
        end
    endgenerate

    generate
        for (slot = 0; slot < FIN_SLOTS; slot = slot + 1) begin : g_grant
            wire [PARTIALS-1:0] yield = (older == slot) ? {PARTIALS{1'b0}} : copy_want[FIN_SLOTS-1-slot];

            assign copy_grant[slot] = copy_want[slot] & ~bank_busy & ~yield;
        end
    endgenerate

    wire [PARTIALS-1:0] copy_read = copy_grant[0] | copy_grant[1];

    // Slot bookkeeping
    // keep holds free_ptr apart from the read slot copies in the finisher.
    (* keep *)
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slot_claimed <= {FIN_SLOTS{1'b0}};
            claim_ptr    <= 1'b0;
            free_ptr     <= 1'b0;
        end else begin
            if (claim) begin
                slot_claimed[claim_ptr] <= 1'b1;
                claim_ptr <= !claim_ptr;
            end
            if (fin_free_valid) begin
                slot_claimed[free_ptr] <= 1'b0;
                free_ptr <= !free_ptr;
            end
        end
    end

    always @(posedge clk) begin
        if (claim) begin
            slot_domain[claim_ptr]  <= claim_domain;
            slot_written[claim_ptr] <= claim_written;
        end
    end

    // Copy range per slot and partial, restarted by the claim
    generate
        for (slot = 0; slot < FIN_SLOTS; slot = slot + 1) begin : g_copy
            localparam [0:0] SLOT_ID = slot;

            for (part = 0; part < PARTIALS; part = part + 1) begin : g_part
                reg [PTR_W-1:0] ptr;
                reg [PTR_W-1:0] limit;

                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        ptr   <= {PTR_W{1'b0}};
                        limit <= {PTR_W{1'b0}};
                    end else if (claim && (claim_ptr == SLOT_ID)) begin
                        ptr   <= {PTR_W{1'b0}};
                        limit <= claim_end[part];
                    end else if (copy_grant[slot][part]) begin
                        ptr <= ptr + 1'b1;
                    end
                end

                assign copy_ptr[slot*PARTIALS+part] = ptr;
                assign copy_end[slot*PARTIALS+part] = limit;
            end
        end
    endgenerate

    // Accumulator banks and lanes
    wire                           acc_write = valid_s[OUT] && row_s[OUT];
    wire [PARTIALS-1:0]            copy_source;
    wire [DOMAIN_W-1:0]            copy_domain [0:PARTIALS-1];
    wire [PTR_W-1:0]               copy_chunk  [0:PARTIALS-1];
    wire [PARTIALS-1:0]            bank_read = lane_read | copy_read;
    wire [PARTIALS*ACC_ADDR_W-1:0] bank_raddr;
    wire [PARTIALS*CHUNK_W-1:0]    bank_rdata;
    wire [CHUNK_W-1:0]             through_data;

    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_bank
            localparam [1:0] PART_ID = part;
            assign copy_source[part] = copy_grant[older][part] ? older : newer;
            assign copy_domain[part] = slot_domain[copy_source[part]];
            assign copy_chunk[part]  = copy_ptr[{copy_source[part], PART_ID}];
            assign bank_raddr[part*ACC_ADDR_W +: ACC_ADDR_W] = lane_read[part] ?
                                                               {in_domain, in_index} :
                                                               {copy_domain[part], copy_chunk[part][CHUNK_ID_W-1:0]};
        end
    endgenerate

    // Bank write ports
    // Every bank has its own write enable and address flops, loaded a stage
    // ahead of the adder output, because addr_s alone would drive the pins of
    // all 64 accumulator macros. keep stops Yosys from merging the copies.
    wire [PARTIALS-1:0]            bank_we;
    wire [PARTIALS*ACC_ADDR_W-1:0] bank_waddr;

    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_bank_write
            localparam [1:0] PART_ID = part;
            reg                  we;
            reg [ACC_ADDR_W-1:0] waddr;

            (* keep *)
            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    we <= 1'b0;
                end else begin
                    we <= valid_s[OUT-1] && row_s[OUT-1] && (part_late == PART_ID);
                end
            end

            (* keep *)
            always @(posedge clk) begin
                waddr <= addr_s[OUT-1][ACC_ADDR_W-1:0];
            end

            assign bank_we[part] = we;
            assign bank_waddr[part*ACC_ADDR_W +: ACC_ADDR_W] = waddr;
        end
    endgenerate

    emp_red_lanes u_lanes (
        .clk         (clk),
        .rst_n       (rst_n),
        .add_valid   (valid_s[1] && row_s[1]),
        .add_first   (first_s[1]),
        .add_max     (max_s[1]),
        .add_addr    (addr_s[1]),
        .add_data    (data_s1),
        .result_write(acc_write),
        .result_addr (result_addr),
        .bank_we     (bank_we),
        .bank_waddr  (bank_waddr),
        .bank_read   (bank_read),
        .bank_raddr  (bank_raddr),
        .bank_rdata  (bank_rdata),
        .through_data(through_data)
    );

    // Finish buffer writes
    // Direct chunks are written from the write-through register a cycle
    // after the adder output. Copies land the cycle after their bank read.
    reg                  direct_valid;
    reg                  direct_slot;
    reg [PARTIALS-1:0]   copy_valid;
    reg                  copy_slot  [0:PARTIALS-1];
    integer p;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            direct_valid <= 1'b0;
            copy_valid   <= {PARTIALS{1'b0}};
        end else begin
            direct_valid <= direct_next;
            copy_valid   <= copy_read;
        end
    end

    always @(posedge clk) begin
        direct_slot <= dslot_s[OUT];
        for (p = 0; p < PARTIALS; p = p + 1) begin
            copy_slot[p] <= copy_source[p];
        end
    end

    // Finish buffer write ports
    // Every bank has its own write enable and address flops, loaded with the
    // copy or direct chunk a cycle ahead, so that no flop drives the pins of
    // more than one bank. keep stops Yosys from merging the copies.
    wire [BUF_BANKS-1:0]            buf_we;
    wire [BUF_BANKS*BUF_ADDR_W-1:0] buf_waddr;
    wire [PARTIALS*CHUNK_W-1:0]     buf_wdata;
    genvar sub;

    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_buf
            localparam [1:0] PART_ID = part;
            wire                  direct_here = direct_next && (part_out == PART_ID);
            wire [BUF_ADDR_W-1:0] copy_addr   = {copy_source[part], copy_chunk[part][CHUNK_ID_W-1:0]};
            wire [BUF_ADDR_W-1:0] direct_addr = {dslot_s[OUT], result_addr[CHUNK_ID_W-1:0]};

            for (sub = 0; sub < FIN_SUBS; sub = sub + 1) begin : g_sub
                localparam BANK = part * FIN_SUBS + sub;
                reg                  we;
                reg [BUF_ADDR_W-1:0] waddr;

                (* keep *)
                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        we <= 1'b0;
                    end else begin
                        we <= copy_read[part] || direct_here;
                    end
                end

                (* keep *)
                always @(posedge clk) begin
                    waddr <= copy_read[part] ? copy_addr : direct_addr;
                end

                assign buf_we[BANK] = we;
                assign buf_waddr[BANK*BUF_ADDR_W +: BUF_ADDR_W] = waddr;
            end

            assign buf_wdata[part*CHUNK_W +: CHUNK_W] = copy_valid[part] ? bank_rdata[part*CHUNK_W +: CHUNK_W] : through_data;
        end
    endgenerate

    // Slot ready for the finisher
    // Every copy read is done and written, and no direct chunk of the slot is
    // left in the lanes or the write-through register.
    wire [FIN_SLOTS-1:0] slot_ready;

    generate
        for (slot = 0; slot < FIN_SLOTS; slot = slot + 1) begin : g_ready
            reg direct_left;
            reg copy_left;
            integer i;

            always @(*) begin
                direct_left = direct_valid && (direct_slot == slot);
                for (i = 1; i <= OUT; i = i + 1) begin
                    direct_left = direct_left || (valid_s[i] && direct_s[i] && (dslot_s[i] == slot));
                end
                copy_left = (copy_want[slot] != {PARTIALS{1'b0}});
                for (i = 0; i < PARTIALS; i = i + 1) begin
                    copy_left = copy_left || (copy_valid[i] && (copy_slot[i] == slot));
                end
            end

            assign slot_ready[slot] = slot_claimed[slot] && !direct_left && !copy_left;
        end
    endgenerate

    // Finisher
    emp_red_fin u_fin (
        .clk          (clk),
        .rst_n        (rst_n),
        .event_push   (valid_s[OUT] && event_s[OUT]),
        .event_meta   (meta_s[OUT]),
        .event_pop    (event_pop),
        .buf_we       (buf_we),
        .buf_waddr    (buf_waddr),
        .buf_wdata    (buf_wdata),
        .read_slot    (free_ptr),
        .slot_ready   (slot_ready),
        .slot_written ({slot_written[1], slot_written[0]}),
        .free_valid   (fin_free_valid),
        .red_out_valid(red_out_valid),
        .wr_out_ready (wr_out_ready),
        .red_out_data (red_out_data),
        .red_out_group(red_out_group),
        .red_out_last (red_out_last),
        .red_out_meta (red_out_meta)
    );

endmodule
