// Finisher of the reduction unit. It owns the two-slot finish buffer and an
// ordered queue of events (finished bags, empty bags, FAULT and END). Bags use
// the slots in turn, and a bag starts once its slot has been filled. It reads
// eight elements of all four partials per cycle, adds them as (p0+p1)+(p2+p3)
// and scales a mean bag by the RN(1/len) that its meta carries in the weight
// field. Max runs through the same adders with -0 as the other operand, which
// passes every value unchanged.
module emp_red_fin (
    clk,
    rst_n,
    event_push,
    event_meta,
    event_pop,
    buf_we,
    buf_waddr,
    buf_wdata,
    read_slot,
    slot_ready,
    slot_written,
    free_valid,
    red_out_valid,
    wr_out_ready,
    red_out_data,
    red_out_group,
    red_out_last,
    red_out_meta
);

    `include "emp_defs.vh"

    localparam FIN_SLOTS = 2;
    localparam BUF_ADDR_W = 1 + CHUNK_ID_W;
    localparam FIN_SUBS = CHUNK_W / FIN_W;
    localparam BUF_BANKS = PARTIALS * FIN_SUBS;

    input wire clk;
    input wire rst_n;

    // Events in lane order
    input wire event_push;
    input wire [RM_W-1:0] event_meta;
    output wire event_pop;

    // Finish buffer writes, one port per bank
    input wire [BUF_BANKS-1:0] buf_we;
    input wire [BUF_BANKS*BUF_ADDR_W-1:0] buf_waddr;
    input wire [PARTIALS*CHUNK_W-1:0] buf_wdata;

    // Finish slots
    input wire read_slot;
    input wire [FIN_SLOTS-1:0] slot_ready;
    input wire [FIN_SLOTS*PARTIALS-1:0] slot_written;
    output wire free_valid;

    // Finished groups to emp_wr
    output wire red_out_valid;
    input wire wr_out_ready;
    output wire [FIN_W-1:0] red_out_data;
    output wire [FIN_GROUP_W-1:0] red_out_group;
    output wire red_out_last;
    output wire [RM_W-1:0] red_out_meta;

    localparam BUF_DEPTH = FIN_SLOTS * CHUNKS_PER_ROW;
    localparam SUB_W = 2;
    localparam EVENT_DEPTH = 8;
    localparam EVENT_CNT_W = 4;
    localparam OUT_DEPTH = 16;
    localparam OUT_CNT_W = 5;
    localparam ADD_LAT = 4;
    localparam MUL_LAT = 3;
    localparam PIPE_LEN = 1 + 2 * ADD_LAT + MUL_LAT;
    localparam ADD_B_STAGE = ADD_LAT;
    localparam MUL_STAGE = 2 * ADD_LAT;
    localparam [FP_W-1:0] POS_ZERO = 32'h0000_0000;
    localparam [FP_W-1:0] NEG_ZERO = 32'h8000_0000;
    localparam [FP_W-1:0] FP_ONE = 32'h3F80_0000;

    // Event queue
    wire                   ev_valid;
    wire [RM_W-1:0]        ev_meta;
    wire [EVENT_CNT_W-1:0] ev_count_unused;
    wire                   ev_ready_unused;

    emp_fifo #(
        .WIDTH(RM_W),
        .DEPTH(EVENT_DEPTH),
        .CNT_W(EVENT_CNT_W)
    ) u_event_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (event_push),
        .in_ready (ev_ready_unused),
        .in_data  (event_meta),
        .out_valid(ev_valid),
        .out_ready(event_pop),
        .out_data (ev_meta),
        .count    (ev_count_unused)
    );

    wire [KIND_W-1:0] ev_kind = ev_meta[RM_KIND_LSB +: KIND_W];
    wire [MODE_W-1:0] ev_mode = ev_meta[RM_MODE_LSB +: MODE_W];
    wire [DIM_W-1:0]  ev_dim  = ev_meta[RM_DIM_LSB +: DIM_W];
    wire              ev_bag  = (ev_kind == KIND_ROW) || (ev_kind == KIND_ZERO);
    wire              ev_data = ev_bag || (ev_kind == KIND_EMPTY);
    wire              ev_mean = (ev_mode == MODE_MEAN);
    wire              ev_max  = (ev_mode == MODE_MAX);

    wire [DIM_W-1:0]       ev_dim_last = ev_dim - 1'b1;
    wire [FIN_GROUP_W-1:0] ev_last_group = ev_data ? ev_dim_last[DIM_W-2:3] : {FIN_GROUP_W{1'b0}};
    wire                   dim_bits_unused = ^{ev_dim_last[DIM_W-1], ev_dim_last[2:0]};
    wire [PARTIALS-1:0]    ev_written = slot_written[read_slot*PARTIALS +: PARTIALS];
    wire [FP_W-1:0]        ev_recip = ev_meta[RM_WEIGHT_LSB +: FP_W];

    // Issue one group per cycle while the output queue has room
    reg  [FIN_GROUP_W-1:0] group;
    reg  [OUT_CNT_W-1:0]   inflight;
    wire [OUT_CNT_W-1:0]   out_count;
    wire                   out_push;
    wire [OUT_CNT_W:0]     committed = {1'b0, inflight} + {1'b0, out_count};
    wire                   credit_ok = (committed < OUT_DEPTH[OUT_CNT_W:0]);
    wire                   issue = ev_valid && credit_ok && !(ev_bag && !slot_ready[read_slot]);
    wire                   issue_last = (group == ev_last_group);

    assign event_pop  = issue && issue_last;
    assign free_valid = issue && issue_last && ev_bag;

    wire [FIN_GROUP_W-1:0] group_next = !issue ? group : issue_last ? {FIN_GROUP_W{1'b0}} : group + 1'b1;

    // keep holds group apart from the read address copies of the banks
    (* keep *)
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            group    <= {FIN_GROUP_W{1'b0}};
            inflight <= {OUT_CNT_W{1'b0}};
        end else begin
            group <= group_next;
            if (issue && !out_push) begin
                inflight <= inflight + 1'b1;
            end else if (out_push && !issue) begin
                inflight <= inflight - 1'b1;
            end
        end
    end

    // Finish buffer, one bank per partial and group within a chunk
    wire                            slot_next  = read_slot ^ free_valid;
    wire                            buf_read   = issue && ev_bag;
    wire [BUF_BANKS*BUF_ADDR_W-1:0] buf_raddr;
    wire [BUF_BANKS-1:0]            buf_select;
    wire [FIN_W-1:0]                buf_rdata [0:BUF_BANKS-1];

    genvar part;
    genvar sub;
    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_part
            for (sub = 0; sub < FIN_SUBS; sub = sub + 1) begin : g_sub
                localparam [SUB_W-1:0] SUB_ID = sub;
                localparam BANK = part * FIN_SUBS + sub;
                reg [BUF_ADDR_W-1:0] raddr;
                reg                  select;

                // Read address per bank
                // Every bank loads its own copy of the slot and group, because
                // one set of flops on the address pins of all 96 macros is far
                // too slow before buffering. keep stops Yosys from merging them.
                (* keep *)
                always @(posedge clk or negedge rst_n) begin
                    if (!rst_n) begin
                        raddr  <= {BUF_ADDR_W{1'b0}};
                        select <= (SUB_ID == {SUB_W{1'b0}});
                    end else begin
                        raddr  <= {slot_next, group_next[FIN_GROUP_W-1:SUB_W]};
                        select <= (group_next[SUB_W-1:0] == SUB_ID);
                    end
                end

                assign buf_raddr[BANK*BUF_ADDR_W +: BUF_ADDR_W] = raddr;
                assign buf_select[BANK] = select;

                emp_ram_1r1w #(
                    .WIDTH (FIN_W),
                    .DEPTH (BUF_DEPTH),
                    .ADDR_W(BUF_ADDR_W)
                ) u_buf (
                    .clk  (clk),
                    .re   (buf_read && buf_select[BANK]),
                    .raddr(buf_raddr[BANK*BUF_ADDR_W+:BUF_ADDR_W]),
                    .rdata(buf_rdata[BANK]),
                    .we   (buf_we[BANK]),
                    .waddr(buf_waddr[BANK*BUF_ADDR_W+:BUF_ADDR_W]),
                    .wdata(buf_wdata[part*CHUNK_W+sub*FIN_W+:FIN_W])
                );
            end
        end
    endgenerate

    // Control pipeline, index 0 is the read data stage
    reg [PIPE_LEN-1:0]    pipe_valid;
    reg                   pipe_bag     [0:PIPE_LEN-1];
    reg                   pipe_max     [0:PIPE_LEN-1];
    reg [FP_W-1:0]        pipe_recip   [0:MUL_STAGE];
    reg                   pipe_last    [0:PIPE_LEN-1];
    reg [FIN_GROUP_W-1:0] pipe_group   [0:PIPE_LEN-1];
    reg [PARTIALS-1:0]    written_f1;
    reg [SUB_W-1:0]       sub_f1;
    integer stage;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pipe_valid <= {PIPE_LEN{1'b0}};
        end else begin
            pipe_valid <= {pipe_valid[PIPE_LEN-2:0], issue};
        end
    end

    always @(posedge clk) begin
        pipe_bag[0]   <= ev_bag;
        pipe_max[0]   <= ev_max;
        pipe_recip[0] <= (ev_bag && ev_mean) ? ev_recip : FP_ONE;
        pipe_last[0]  <= issue_last;
        pipe_group[0] <= group;
        written_f1    <= ev_written;
        sub_f1        <= group[SUB_W-1:0];
        for (stage = 1; stage < PIPE_LEN; stage = stage + 1) begin
            pipe_bag[stage]   <= pipe_bag[stage-1];
            pipe_max[stage]   <= pipe_max[stage-1];
            pipe_last[stage]  <= pipe_last[stage-1];
            pipe_group[stage] <= pipe_group[stage-1];
        end
        for (stage = 1; stage <= MUL_STAGE; stage = stage + 1) begin
            pipe_recip[stage] <= pipe_recip[stage-1];
        end
    end

    // Partials of the group, empty bags and markers read as +0
    wire [FIN_W-1:0] part_word[0:PARTIALS-1];

    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_word
            assign part_word[part] = pipe_bag[0] ? buf_rdata[part*FIN_SUBS+{{(FP_W-SUB_W){1'b0}}, sub_f1}] : {FIN_W{1'b0}};
        end
    endgenerate

    wire [FIN_W-1:0] pair_low;
    wire [FIN_W-1:0] pair_high;
    wire [FIN_W-1:0] total;
    wire [FIN_W-1:0] scaled;
    wire [3*FIN_ELEMS-1:0] core_valid_unused;
    wire [FIN_ELEMS-1:0] scale_valid_unused;
    wire [FP_W-1:0]  recip_f9 = pipe_recip[MUL_STAGE];

    genvar elem;
    generate
        for (elem = 0; elem < FIN_ELEMS; elem = elem + 1) begin : g_elem
            wire [FP_W-1:0] raw0 = part_word[0][elem*FP_W +: FP_W];
            wire [FP_W-1:0] raw1 = part_word[1][elem*FP_W +: FP_W];
            wire [FP_W-1:0] raw2 = part_word[2][elem*FP_W +: FP_W];
            wire [FP_W-1:0] raw3 = part_word[3][elem*FP_W +: FP_W];

            // Unwritten partials are +0 for sums and a copy of p0 for max
            wire [FP_W-1:0] fill = pipe_max[0] ? raw0 : POS_ZERO;
            wire [FP_W-1:0] p0 = written_f1[0] ? raw0 : fill;
            wire [FP_W-1:0] p1 = written_f1[1] ? raw1 : fill;
            wire [FP_W-1:0] p2 = written_f1[2] ? raw2 : fill;
            wire [FP_W-1:0] p3 = written_f1[3] ? raw3 : fill;
            wire [FP_W-1:0] max01;
            wire [FP_W-1:0] max23;
            wire [FP_W-1:0] max_all;

            emp_red_max u_max01 (
                .a     (p0),
                .b     (p1),
                .larger(max01)
            );

            emp_red_max u_max23 (
                .a     (p2),
                .b     (p3),
                .larger(max23)
            );

            emp_fp32_add u_add01 (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (pipe_valid[0]),
                .a        (pipe_max[0] ? max01 : p0),
                .b        (pipe_max[0] ? NEG_ZERO : p1),
                .out_valid(core_valid_unused[3*elem]),
                .sum      (pair_low[elem*FP_W+:FP_W])
            );

            emp_fp32_add u_add23 (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (pipe_valid[0]),
                .a        (pipe_max[0] ? max23 : p2),
                .b        (pipe_max[0] ? NEG_ZERO : p3),
                .out_valid(core_valid_unused[3*elem+1]),
                .sum      (pair_high[elem*FP_W+:FP_W])
            );

            emp_red_max u_max_all (
                .a     (pair_low[elem*FP_W+:FP_W]),
                .b     (pair_high[elem*FP_W+:FP_W]),
                .larger(max_all)
            );

            emp_fp32_add u_add_total (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (pipe_valid[ADD_B_STAGE]),
                .a        (pipe_max[ADD_B_STAGE] ? max_all : pair_low[elem*FP_W+:FP_W]),
                .b        (pipe_max[ADD_B_STAGE] ? NEG_ZERO : pair_high[elem*FP_W+:FP_W]),
                .out_valid(core_valid_unused[3*elem+2]),
                .sum      (total[elem*FP_W+:FP_W])
            );

            // Sum and max multiply by 1.0, which is exact
            emp_fp32_mul u_scale (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (pipe_valid[MUL_STAGE]),
                .a        (total[elem*FP_W+:FP_W]),
                .b        (recip_f9),
                .out_valid(scale_valid_unused[elem]),
                .prod     (scaled[elem*FP_W+:FP_W])
            );
        end
    endgenerate

    // Output queue and the meta of each event in flight
    wire               out_valid;
    wire               out_ready_unused;
    wire               meta_ready_unused;
    wire               meta_valid_unused;
    wire [OUT_CNT_W-1:0] meta_count_unused;
    wire [RM_W-1:0]    push_meta = ev_data ? {ev_meta[RM_W-1:RM_KIND_LSB+KIND_W], KIND_ROW} : ev_meta;

    assign out_push = pipe_valid[PIPE_LEN-1];

    // Data and group travel in two FIFOs under one handshake, so that each
    // array stays within the synthesis flow's 4,096-bit memory limit
    wire [FIN_W-1:0]            out_data;
    wire [FIN_GROUP_W:0]        out_tag;
    wire                        tag_valid_unused;
    wire                        tag_ready_unused;
    wire [OUT_CNT_W-1:0]        tag_count_unused;

    emp_fifo #(
        .WIDTH(FIN_W),
        .DEPTH(OUT_DEPTH),
        .CNT_W(OUT_CNT_W)
    ) u_out_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push),
        .in_ready (out_ready_unused),
        .in_data  (scaled),
        .out_valid(out_valid),
        .out_ready(wr_out_ready),
        .out_data (out_data),
        .count    (out_count)
    );

    emp_fifo #(
        .WIDTH(FIN_GROUP_W + 1),
        .DEPTH(OUT_DEPTH),
        .CNT_W(OUT_CNT_W)
    ) u_out_tag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push),
        .in_ready (tag_ready_unused),
        .in_data  ({pipe_group[PIPE_LEN-1], pipe_last[PIPE_LEN-1]}),
        .out_valid(tag_valid_unused),
        .out_ready(wr_out_ready),
        .out_data (out_tag),
        .count    (tag_count_unused)
    );

    emp_fifo #(
        .WIDTH(RM_W),
        .DEPTH(OUT_DEPTH),
        .CNT_W(OUT_CNT_W)
    ) u_meta_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (issue && (group == {FIN_GROUP_W{1'b0}})),
        .in_ready (meta_ready_unused),
        .in_data  (push_meta),
        .out_valid(meta_valid_unused),
        .out_ready(red_out_valid && wr_out_ready && red_out_last),
        .out_data (red_out_meta),
        .count    (meta_count_unused)
    );

    assign red_out_valid = out_valid;
    assign red_out_data  = out_data;
    assign red_out_group = out_tag[FIN_GROUP_W:1];
    assign red_out_last  = out_tag[0];

endmodule
