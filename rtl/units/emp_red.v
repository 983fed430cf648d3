// Reduction unit: 32 FP32 lanes accumulate row chunks into four partials per
// domain context, and the finisher combines them per bag. A row's last
// update of its partial (position p with p + 4 >= len) is written to the
// bag's finish slot instead of the accumulator, so the next bag of the domain
// can start at once. The first row of each partial never reads the
// accumulator, and a chunk whose partial is still in the adder takes it from
// the adder output or the write-through register.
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

    localparam FIN_SLOTS   = 2;
    localparam ACC_ADDR_W  = DOMAIN_W + CHUNK_ID_W;
    localparam ACC_DEPTH   = NUM_DOMAINS * CHUNKS_PER_ROW;
    localparam FWD_ADDR_W  = 2 + ACC_ADDR_W;
    localparam EVENT_DEPTH = 8;
    localparam EVENT_CNT_W = 4;
    localparam ADD_LAT     = 4;
    localparam RECIP_LAT   = 28;
    localparam [FP_W-1:0] POS_ZERO = 32'h0000_0000;
    localparam [FP_W-1:0] NEG_ZERO = 32'h8000_0000;

    input  wire                    clk;
    input  wire                    rst_n;
    input  wire                    deq_chunk_valid;
    output wire                    red_chunk_ready;
    input  wire [CHUNK_W-1:0]      deq_chunk_data;
    input  wire [RM_W-1:0]         deq_chunk_meta;
    input  wire [CHUNK_ID_W-1:0]   deq_chunk_index;
    input  wire                    deq_chunk_last;
    output wire                    red_out_valid;
    input  wire                    wr_out_ready;
    output wire [FIN_W-1:0]        red_out_data;
    output wire [FIN_GROUP_W-1:0]  red_out_group;
    output wire                    red_out_last;
    output wire [RM_W-1:0]         red_out_meta;

    // ZERO expansion
    // A ZERO row may arrive as one item. We replay it as zero chunks up to the
    // row's last chunk, holding off the input meanwhile.
    reg                  expand_active;
    reg [CHUNK_ID_W-1:0] expand_index;
    reg [RM_W-1:0]       expand_meta;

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
    wire in_fault    = (in_kind == KIND_FAULT);
    wire zero_short  = !expand_active && in_zero_row && deq_chunk_last && (deq_chunk_index != last_chunk);
    wire in_last     = expand_active ? (expand_index == last_chunk) : (deq_chunk_last && !zero_short);
    wire [CHUNK_W-1:0] in_data = in_zero_row ? {CHUNK_W{1'b0}} : deq_chunk_data;

    // Domain contexts
    reg [LEN_W-1:0]       rows_left [0:NUM_DOMAINS-1];
    reg [NUM_DOMAINS-1:0] row_final;
    reg [NUM_DOMAINS-1:0] claim_valid;
    reg [NUM_DOMAINS-1:0] claim_slot;

    // Finish slots
    reg [FIN_SLOTS-1:0]   slot_claimed;
    reg [FIN_SLOTS-1:0]   slot_recip_busy;
    reg [FIN_SLOTS-1:0]   slot_recip_ok;
    reg [PARTIALS-1:0]    slot_written [0:FIN_SLOTS-1];
    reg [FP_W-1:0]        slot_recip   [0:FIN_SLOTS-1];

    // Position bookkeeping
    wire             bag_start = in_row && in_first && (in_part == 2'd0);
    wire             row_start = in_row && (in_index == {CHUNK_ID_W{1'b0}});
    wire [LEN_W-1:0] remaining = bag_start ? in_len : rows_left[in_domain];
    wire             is_final  = row_start ? (remaining <= PARTIALS[LEN_W-1:0]) : row_final[in_domain];
    wire             need_claim = row_start && is_final && !claim_valid[in_domain];

    wire [FIN_SLOTS-1:0] slot_free = ~slot_claimed & ~slot_recip_busy;
    wire                 free_slot = !slot_free[0];
    wire                 row_slot  = need_claim ? free_slot : claim_slot[in_domain];
    wire                 bag_done  = in_row && in_bag_last && in_last;
    wire                 abandon   = in_fault && claim_valid[in_domain];

    // Acceptance, one item per cycle, nothing until the first cycle after reset
    reg                    running;
    reg  [EVENT_CNT_W-1:0] event_count;
    wire                   event_pop;
    wire                   event_item = !in_row || bag_done;
    wire                   event_ok   = (event_count < EVENT_DEPTH[EVENT_CNT_W-1:0]);
    wire                   accept_ok  = event_ok && (!need_claim || (slot_free != {FIN_SLOTS{1'b0}}));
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
            expand_meta <= deq_chunk_meta;
        end
    end

    integer d;
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
                rows_left[d] <= {LEN_W{1'b0}};
            end
            row_final   <= {NUM_DOMAINS{1'b0}};
            claim_valid <= {NUM_DOMAINS{1'b0}};
            claim_slot  <= {NUM_DOMAINS{1'b0}};
        end else if (accept) begin
            if (row_start) begin
                rows_left[in_domain] <= remaining - 1'b1;
                row_final[in_domain] <= is_final;
            end
            if (need_claim) begin
                claim_valid[in_domain] <= 1'b1;
                claim_slot[in_domain]  <= free_slot;
            end
            if (bag_done || in_fault) begin
                claim_valid[in_domain] <= 1'b0;
            end
        end
    end

    // Reciprocal of the bag length, started when a mean bag claims its slot
    wire              recip_start = accept && need_claim && (in_mode == MODE_MEAN);
    wire              recip_valid;
    wire [FP_W-1:0]   recip_value;
    reg  [RECIP_LAT-1:0] recip_tag;

    emp_fp32_recip #(
        .LATENCY (RECIP_LAT)
    ) u_recip (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (recip_start),
        .len       (in_len),
        .out_valid (recip_valid),
        .recip     (recip_value)
    );

    always @(posedge clk) begin
        recip_tag <= {recip_tag[RECIP_LAT-2:0], free_slot};
    end

    wire recip_slot = recip_tag[RECIP_LAT-1];

    // Lane pipeline control, stage 1 is the adder input
    reg                  valid_s [1:ADD_LAT+1];
    reg                  row_s   [1:ADD_LAT+1];
    reg                  first_s [1:ADD_LAT+1];
    reg                  max_s   [1:ADD_LAT+1];
    reg                  final_s [1:ADD_LAT+1];
    reg                  slot_s  [1:ADD_LAT+1];
    reg                  event_s [1:ADD_LAT+1];
    reg                  abandon_s [1:ADD_LAT+1];
    reg [FWD_ADDR_W-1:0] addr_s  [1:ADD_LAT+1];
    reg [RM_W-1:0]       meta_s  [1:ADD_LAT+1];
    reg [CHUNK_W-1:0]    data_s1;
    integer stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (stage = 1; stage <= ADD_LAT + 1; stage = stage + 1) begin
                valid_s[stage] <= 1'b0;
            end
        end else begin
            valid_s[1] <= accept;
            for (stage = 2; stage <= ADD_LAT + 1; stage = stage + 1) begin
                valid_s[stage] <= valid_s[stage-1];
            end
        end
    end

    always @(posedge clk) begin
        row_s[1]     <= in_row;
        first_s[1]   <= in_first;
        max_s[1]     <= (in_mode == MODE_MAX);
        final_s[1]   <= is_final;
        slot_s[1]    <= in_fault ? claim_slot[in_domain] : row_slot;
        event_s[1]   <= event_item;
        abandon_s[1] <= abandon;
        addr_s[1]    <= {in_part, in_domain, in_index};
        meta_s[1]    <= in_meta;
        data_s1      <= in_data;
        for (stage = 2; stage <= ADD_LAT + 1; stage = stage + 1) begin
            row_s[stage]     <= row_s[stage-1];
            first_s[stage]   <= first_s[stage-1];
            max_s[stage]     <= max_s[stage-1];
            final_s[stage]   <= final_s[stage-1];
            slot_s[stage]    <= slot_s[stage-1];
            event_s[stage]   <= event_s[stage-1];
            abandon_s[stage] <= abandon_s[stage-1];
            addr_s[stage]    <= addr_s[stage-1];
            meta_s[stage]    <= meta_s[stage-1];
        end
    end

    localparam OUT = ADD_LAT + 1;

    wire [1:0]          part_s1   = addr_s[1][FWD_ADDR_W-1:ACC_ADDR_W];
    wire [1:0]          part_out  = addr_s[OUT][FWD_ADDR_W-1:ACC_ADDR_W];
    wire [ACC_ADDR_W-1:0] acc_addr_out = addr_s[OUT][ACC_ADDR_W-1:0];
    wire [CHUNK_ID_W-1:0] chunk_out = addr_s[OUT][CHUNK_ID_W-1:0];

    // Accumulator banks, one per partial
    wire [CHUNK_W-1:0] lane_result;
    wire [CHUNK_W-1:0] acc_rdata [0:PARTIALS-1];
    wire               acc_write = valid_s[OUT] && row_s[OUT] && !final_s[OUT];

    genvar bank;
    generate
        for (bank = 0; bank < PARTIALS; bank = bank + 1) begin : g_bank
            emp_ram_1r1w #(
                .WIDTH  (CHUNK_W),
                .DEPTH  (ACC_DEPTH),
                .ADDR_W (ACC_ADDR_W)
            ) u_acc (
                .clk   (clk),
                .re    (accept && in_row && !in_first && (in_part == bank)),
                .raddr ({in_domain, in_index}),
                .rdata (acc_rdata[bank]),
                .we    (acc_write && (part_out == bank)),
                .waddr (acc_addr_out),
                .wdata (lane_result)
            );
        end
    endgenerate

    // Forwarding
    // The chunk four items ahead is on the adder output and the one five
    // ahead is being written, so neither is in the RAM data yet.
    reg                  wt_valid;
    reg [FWD_ADDR_W-1:0] wt_addr;
    reg [CHUNK_W-1:0]    wt_data;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wt_valid <= 1'b0;
        end else begin
            wt_valid <= acc_write;
        end
    end

    always @(posedge clk) begin
        wt_addr <= addr_s[OUT];
        wt_data <= lane_result;
    end

    wire fwd_adder = acc_write && (addr_s[OUT] == addr_s[1]);
    wire fwd_write = wt_valid && (wt_addr == addr_s[1]);
    wire [CHUNK_W-1:0] acc_word = fwd_adder ? lane_result :
                                  fwd_write ? wt_data : acc_rdata[part_s1];

    // Lanes
    wire [LANES-1:0] lane_valid_unused;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [FP_W-1:0] x    = data_s1[lane*FP_W +: FP_W];
            wire [FP_W-1:0] acc  = acc_word[lane*FP_W +: FP_W];
            wire [FP_W-1:0] peer = first_s[1] ? x : acc;
            wire [FP_W-1:0] larger;

            emp_red_max u_max (
                .a      (x),
                .b      (peer),
                .larger (larger)
            );

            // Max passes through the adder with -0, the first sum row adds +0
            emp_fp32_add u_add (
                .clk       (clk),
                .rst_n     (rst_n),
                .in_valid  (valid_s[1] && row_s[1]),
                .a         (max_s[1] ? larger : x),
                .b         (max_s[1] ? NEG_ZERO : (first_s[1] ? POS_ZERO : acc)),
                .out_valid (lane_valid_unused[lane]),
                .sum       (lane_result[lane*FP_W +: FP_W])
            );
        end
    endgenerate

    // Slot bookkeeping
    wire fin_free_valid;
    wire fin_free_slot;
    wire drop_valid = valid_s[OUT] && abandon_s[OUT];
    wire drop_slot  = slot_s[OUT];
    integer s;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slot_claimed    <= {FIN_SLOTS{1'b0}};
            slot_recip_busy <= {FIN_SLOTS{1'b0}};
            slot_recip_ok   <= {FIN_SLOTS{1'b0}};
            for (s = 0; s < FIN_SLOTS; s = s + 1) begin
                slot_written[s] <= {PARTIALS{1'b0}};
            end
        end else begin
            if (accept && need_claim) begin
                slot_claimed[free_slot]    <= 1'b1;
                slot_recip_ok[free_slot]   <= 1'b0;
                slot_recip_busy[free_slot] <= recip_start;
                slot_written[free_slot]    <= {PARTIALS{1'b0}};
            end
            if (accept && row_start && is_final) begin
                slot_written[row_slot][in_part] <= 1'b1;
            end
            if (fin_free_valid) begin
                slot_claimed[fin_free_slot] <= 1'b0;
            end
            if (drop_valid) begin
                slot_claimed[drop_slot] <= 1'b0;
            end
            if (recip_valid) begin
                slot_recip_busy[recip_slot] <= 1'b0;
                slot_recip_ok[recip_slot]   <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (recip_valid) begin
            slot_recip[recip_slot] <= recip_value;
        end
    end

    // Finisher
    emp_red_fin u_fin (
        .clk           (clk),
        .rst_n         (rst_n),
        .event_push    (valid_s[OUT] && event_s[OUT]),
        .event_slot    (slot_s[OUT]),
        .event_meta    (meta_s[OUT]),
        .event_pop     (event_pop),
        .buf_we        (valid_s[OUT] && row_s[OUT] && final_s[OUT]),
        .buf_part      (part_out),
        .buf_waddr     ({slot_s[OUT], chunk_out}),
        .buf_wdata     (lane_result),
        .slot_written  ({slot_written[1], slot_written[0]}),
        .slot_recip    ({slot_recip[1], slot_recip[0]}),
        .slot_recip_ok (slot_recip_ok),
        .free_valid    (fin_free_valid),
        .free_slot     (fin_free_slot),
        .red_out_valid (red_out_valid),
        .wr_out_ready  (wr_out_ready),
        .red_out_data  (red_out_data),
        .red_out_group (red_out_group),
        .red_out_last  (red_out_last),
        .red_out_meta  (red_out_meta)
    );

endmodule
