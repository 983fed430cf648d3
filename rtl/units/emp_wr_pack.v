// Output packer of the writer. Finished groups wait in a two-entry skid
// buffer, are rounded to the job's output format and merged into the job
// slot's partial beat, which waits in a 64-entry RAM between bags, so jobs can
// interleave at bag boundaries. Full beats go to the beat queue, and we close a
// burst at 16 beats, at a 4 KB boundary, at the end of every bag and when a
// FAULT or END flushes the partial beat.
module emp_wr_pack (
    clk,
    rst_n,
    cap_valid,
    cap_jslot,
    cap_out_qaddr,
    cap_out_bf16,
    red_out_valid,
    wr_out_ready,
    red_out_data,
    red_out_last,
    red_out_kind,
    red_out_jslot,
    red_out_bag,
    red_out_code,
    red_out_detail,
    beat_push,
    beat_space,
    beat_data,
    beat_mask,
    burst_push,
    burst_space,
    burst_jslot,
    burst_line,
    burst_len,
    burst_bag,
    bag_end_push,
    fault_push,
    fault_ready,
    fault_jslot,
    fault_code,
    fault_detail,
    fault_bag,
    end_push,
    end_jslot
);

    `include "emp_defs.vh"

    localparam QUARTERS = LINE_BYTES / OUT_ALIGN_BYTES;
    localparam QUARTER_BITS = 8 * OUT_ALIGN_BYTES;
    localparam QUARTER_W = 2;
    localparam OUT_ALIGN_W = 4;
    localparam QADDR_W = ADDR_W - OUT_ALIGN_W;
    localparam PAGE_LINE_W = PAGE_OFS_W - LINE_OFS_W;
    localparam MAX_BURST_BEATS = 16;
    localparam BURST_LEN_W = 4;
    localparam BEAT_CNT_W = 5;
    localparam BF16_W = 16;
    localparam FAULT_W = BAG_W + DETAIL_W + CODE_W;
    localparam SKID_W = KIND_W + JSLOT_W + 1 + FIN_W;
    localparam SKID_DEPTH = 2;
    localparam SKID_CNT_W = 2;

    input wire clk;
    input wire rst_n;

    // Job capture
    input wire cap_valid;
    input wire [JSLOT_W-1:0] cap_jslot;
    input wire [QADDR_W-1:0] cap_out_qaddr;
    input wire cap_out_bf16;

    // Finished groups, FAULT and END
    input wire red_out_valid;
    output wire wr_out_ready;
    input wire [FIN_W-1:0] red_out_data;
    input wire red_out_last;
    input wire [KIND_W-1:0] red_out_kind;
    input wire [JSLOT_W-1:0] red_out_jslot;
    input wire [BAG_W-1:0] red_out_bag;
    input wire [CODE_W-1:0] red_out_code;
    input wire [DETAIL_W-1:0] red_out_detail;

    // Full or flushed beats
    output wire beat_push;
    input wire beat_space;
    output wire [LINE_BITS-1:0] beat_data;
    output wire [QUARTERS-1:0] beat_mask;

    // Closed bursts, bag_burst clear for a flush
    output wire burst_push;
    input wire burst_space;
    output wire [JSLOT_W-1:0] burst_jslot;
    output wire [LINE_ADDR_W-1:0] burst_line;
    output wire [BURST_LEN_W-1:0] burst_len;
    output wire burst_bag;

    // Last group of a bag
    output wire bag_end_push;

    // Job fault record
    output wire fault_push;
    input wire fault_ready;
    output wire [JSLOT_W-1:0] fault_jslot;
    output wire [CODE_W-1:0] fault_code;
    output wire [DETAIL_W-1:0] fault_detail;
    output wire [BAG_W-1:0] fault_bag;

    // Job end, all of its bursts closed
    output wire end_push;
    output wire [JSLOT_W-1:0] end_jslot;

    // BF16 round to nearest even, every NaN to the canonical one
    function [BF16_W-1:0] round_bf16;
        input [FP_W-1:0] value;
        reg              is_nan;
        reg              round_up;
        begin
            is_nan     = (value[30:23] == 8'hFF) && (value[22:0] != 23'd0);
            round_up   = value[15] && (value[16] || (value[14:0] != 15'd0));
            round_bf16 = is_nan ? BF16_QNAN : value[31:16] + {{(BF16_W - 1) {1'b0}}, round_up};
        end
    endfunction

    function [FP_W-1:0] quiet_fp32;
        input [FP_W-1:0] value;
        begin
            if ((value[30:23] == 8'hFF) && (value[22:0] != 23'd0)) begin
                quiet_fp32 = FP32_QNAN;
            end else begin
                quiet_fp32 = value;
            end
        end
    endfunction

    // Per job slot stream position
    reg  [QADDR_W-1:0]            slot_next [0:NUM_JSLOTS-1];
    reg  [QUARTER_W-1:0]          slot_low  [0:NUM_JSLOTS-1];
    reg  [NUM_JSLOTS-1:0]         slot_bf16;

    reg                           pack_live;
    wire                          fire_s2;
    reg                           valid_s2;
    wire                          advance_s1 = !valid_s2 || fire_s2;

    // Stage 1: skid buffer. A FAULT carries its code, detail and bag in the
    // data field, because it has no data of its own.
    wire                          valid_s1;
    wire [SKID_W-1:0]             skid_out;
    wire [SKID_CNT_W-1:0]         skid_used;
    wire                          unused_skid_in_ready;
    wire [FAULT_W-1:0]            fault_fields = {red_out_bag, red_out_detail, red_out_code};
    wire [FIN_W-1:0]              skid_payload = (red_out_kind == KIND_FAULT) ?
                                                 {{(FIN_W - FAULT_W) {1'b0}}, fault_fields} : red_out_data;

    assign wr_out_ready = pack_live && (skid_used != SKID_DEPTH[SKID_CNT_W-1:0]);

    emp_fifo #(
        .WIDTH(SKID_W),
        .DEPTH(SKID_DEPTH),
        .CNT_W(SKID_CNT_W)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (red_out_valid && wr_out_ready),
        .in_ready (unused_skid_in_ready),
        .in_data  ({red_out_kind, red_out_jslot, red_out_last, skid_payload}),
        .out_valid(valid_s1),
        .out_ready(advance_s1),
        .out_data (skid_out),
        .count    (skid_used)
    );

    wire [KIND_W-1:0]             kind_s1    = skid_out[SKID_W-1-:KIND_W];
    wire [JSLOT_W-1:0]            jslot_s1   = skid_out[FIN_W+1+:JSLOT_W];
    wire                          last_s1    = skid_out[FIN_W];
    wire [FIN_W-1:0]              payload_s1 = skid_out[FIN_W-1:0];
    wire                          data_item_s1 = (kind_s1 != KIND_FAULT) && (kind_s1 != KIND_END);
    wire                          bf16_s1    = slot_bf16[jslot_s1];
    wire                          take_s1    = valid_s1 && advance_s1;

    // Round to the output format
    reg  [FIN_ELEMS*BF16_W-1:0]   bf16_group_s1;
    reg  [FIN_W-1:0]              fp32_group_s1;
    integer                       element;

    always @(*) begin
        for (element = 0; element < FIN_ELEMS; element = element + 1) begin
            bf16_group_s1[element*BF16_W+:BF16_W] = round_bf16(payload_s1[element*FP_W+:FP_W]);
            fp32_group_s1[element*FP_W+:FP_W]     = quiet_fp32(payload_s1[element*FP_W+:FP_W]);
        end
    end

    wire [FIN_W-1:0] group_s1 = !data_item_s1 ? payload_s1 :
                                bf16_s1 ? {{(FIN_W - FIN_ELEMS * BF16_W) {1'b0}}, bf16_group_s1} :
                                          fp32_group_s1;

    // Stage 2 registers
    reg                           data_item_s2;
    reg                           fault_item_s2;
    reg  [JSLOT_W-1:0]            jslot_s2;
    reg                           last_s2;
    reg                           bf16_s2;
    reg  [FIN_W-1:0]              group_s2;
    reg  [QADDR_W-1:0]            next_s2;
    reg  [QUARTER_W-1:0]          low_s2;

    // Last partial beat written, for the read in the same cycle
    reg                           bypass_valid;
    reg  [JSLOT_W-1:0]            bypass_jslot;
    reg  [LINE_BITS-1:0]          bypass_data;

    // Open burst
    reg                           open_valid;
    reg  [LINE_ADDR_W-1:0]        open_line;
    reg  [BEAT_CNT_W-1:0]         open_beats;

    // Partial beat store
    wire [LINE_BITS-1:0]          ram_rdata;
    wire [LINE_BITS-1:0]          partial_new_s2;
    wire                          ram_we;

    emp_ram_1r1w #(
        .WIDTH (LINE_BITS),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_partial_ram (
        .clk  (clk),
        .re   (take_s1),
        .raddr(jslot_s1),
        .rdata(ram_rdata),
        .we   (ram_we),
        .waddr(jslot_s2),
        .wdata(partial_new_s2)
    );

    // Stage 2: merge into the partial beat
    wire [QUARTER_W-1:0]   quarter_s2 = next_s2[QUARTER_W-1:0];
    wire [LINE_ADDR_W-1:0] line_s2    = next_s2[QADDR_W-1:QUARTER_W];

    wire [LINE_BITS-1:0] partial_s2 = (bypass_valid && (bypass_jslot == jslot_s2)) ?
                                      bypass_data : ram_rdata;

    wire [QUARTERS-1:0]  first_sel_s2  = {{(QUARTERS - 1) {1'b0}}, 1'b1} << quarter_s2;
    wire [QUARTERS-1:0]  second_sel_s2 = bf16_s2 ? {QUARTERS{1'b0}} : (first_sel_s2 << 1);
    wire [QUARTERS-1:0]  from_low_s2   = {QUARTERS{1'b1}} << low_s2;
    wire [QUARTERS-1:0]  below_next_s2 = first_sel_s2 - 1'b1;

    reg  [LINE_BITS-1:0] merged_s2;
    integer              quarter;

    always @(*) begin
        for (quarter = 0; quarter < QUARTERS; quarter = quarter + 1) begin
            if (first_sel_s2[quarter]) begin
                merged_s2[quarter*QUARTER_BITS+:QUARTER_BITS] = group_s2[0+:QUARTER_BITS];
            end else if (second_sel_s2[quarter]) begin
                merged_s2[quarter*QUARTER_BITS+:QUARTER_BITS] = group_s2[QUARTER_BITS+:QUARTER_BITS];
            end else begin
                merged_s2[quarter*QUARTER_BITS+:QUARTER_BITS] = partial_s2[quarter*QUARTER_BITS+:QUARTER_BITS];
            end
        end
    end

    // An FP32 group at quarter 3 spills its upper half into the next beat
    wire spill_s2     = !bf16_s2 && (quarter_s2 == 2'd3);
    wire beat_full_s2 = data_item_s2 && (bf16_s2 ? (quarter_s2 == 2'd3) : quarter_s2[1]);
    wire flush_s2     = !data_item_s2 && (quarter_s2 != low_s2);
    wire emit_s2      = beat_full_s2 || flush_s2;

    assign partial_new_s2 = spill_s2 ?
                            {merged_s2[LINE_BITS-1:QUARTER_BITS], group_s2[QUARTER_BITS+:QUARTER_BITS]} :
                            merged_s2;

    wire [QADDR_W-1:0]   step_s2     = bf16_s2 ? {{(QADDR_W - 1) {1'b0}}, 1'b1} : {{(QADDR_W - 2) {1'b0}}, 2'd2};
    wire [QADDR_W-1:0]   next_new_s2 = data_item_s2 ? next_s2 + step_s2 : next_s2;
    wire [QUARTER_W-1:0] low_new_s2  = !data_item_s2 ? quarter_s2 :
                                       beat_full_s2 ? {QUARTER_W{1'b0}} : low_s2;

    // Burst building
    wire [BEAT_CNT_W-1:0]  beats_held_s2  = open_valid ? open_beats : {BEAT_CNT_W{1'b0}};
    wire [BEAT_CNT_W-1:0]  beats_after_s2 = beats_held_s2 + {{(BEAT_CNT_W - 1) {1'b0}}, emit_s2};
    wire [LINE_ADDR_W-1:0] start_line_s2  = open_valid ? open_line : line_s2;
    wire                   page_end_s2    = emit_s2 && (&line_s2[PAGE_LINE_W-1:0]);
    wire                   bag_end_s2     = !data_item_s2 || last_s2;
    wire                   close_s2       = (beats_after_s2 != {BEAT_CNT_W{1'b0}}) &&
                                            ((beats_after_s2 == MAX_BURST_BEATS[BEAT_CNT_W-1:0]) ||
                                             page_end_s2 || bag_end_s2);

    assign fire_s2 = valid_s2 &&
                     (!emit_s2 || beat_space) &&
                     (!close_s2 || burst_space) &&
                     (!fault_item_s2 || fault_ready);

    assign ram_we = fire_s2 && data_item_s2;

    assign beat_push    = fire_s2 && emit_s2;
    assign beat_data    = data_item_s2 ? merged_s2 : partial_s2;
    assign beat_mask    = data_item_s2 ? from_low_s2 : (from_low_s2 & below_next_s2);

    assign burst_push   = fire_s2 && close_s2;
    assign burst_jslot  = jslot_s2;
    assign burst_line   = start_line_s2;
    assign burst_len    = beats_after_s2[BURST_LEN_W-1:0] - 1'b1;
    assign burst_bag    = data_item_s2;

    assign bag_end_push = fire_s2 && data_item_s2 && last_s2;

    assign fault_push   = fire_s2 && fault_item_s2;
    assign fault_jslot  = jslot_s2;
    assign fault_code   = group_s2[CODE_W-1:0];
    assign fault_detail = group_s2[CODE_W+:DETAIL_W];
    assign fault_bag    = group_s2[CODE_W+DETAIL_W+:BAG_W];

    assign end_push     = fire_s2 && !data_item_s2 && !fault_item_s2;
    assign end_jslot    = jslot_s2;

    // The item behind takes its slot position from the one in stage 2 when
    // both belong to the same slot, because the store is written only as the
    // stage 2 item leaves.
    wire                 chain_s1     = valid_s2 && (jslot_s2 == jslot_s1);
    wire [QADDR_W-1:0]   next_load_s1 = chain_s1 ? next_new_s2 : slot_next[jslot_s1];
    wire [QUARTER_W-1:0] low_load_s1  = chain_s1 ? low_new_s2 : slot_low[jslot_s1];

    // Pipeline control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pack_live    <= 1'b0;
            valid_s2     <= 1'b0;
            bypass_valid <= 1'b0;
            open_valid   <= 1'b0;
        end else begin
            pack_live <= 1'b1;

            if (advance_s1) begin
                valid_s2 <= valid_s1;
            end

            if (ram_we) begin
                bypass_valid <= 1'b1;
            end

            if (fire_s2) begin
                if (close_s2) begin
                    open_valid <= 1'b0;
                end else if (emit_s2) begin
                    open_valid <= 1'b1;
                end
            end
        end
    end

    // Payload registers
    always @(posedge clk) begin
        if (take_s1) begin
            data_item_s2  <= data_item_s1;
            fault_item_s2 <= (kind_s1 == KIND_FAULT);
            jslot_s2      <= jslot_s1;
            last_s2       <= last_s1;
            bf16_s2       <= bf16_s1;
            group_s2      <= group_s1;
            next_s2       <= next_load_s1;
            low_s2        <= low_load_s1;
        end

        if (ram_we) begin
            bypass_jslot <= jslot_s2;
            bypass_data  <= partial_new_s2;
        end

        if (fire_s2 && emit_s2 && !close_s2) begin
            open_line  <= start_line_s2;
            open_beats <= beats_after_s2;
        end
    end

    // Slot positions, a capture wins over the pipeline
    genvar s;
    generate
        for (s = 0; s < NUM_JSLOTS; s = s + 1) begin : g_slot
            wire [JSLOT_W-1:0] slot_id = s;
            wire               leave   = fire_s2 && (jslot_s2 == slot_id);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    slot_next[s] <= {QADDR_W{1'b0}};
                    slot_low[s]  <= {QUARTER_W{1'b0}};
                    slot_bf16[s] <= 1'b0;
                end else if (cap_valid && (cap_jslot == slot_id)) begin
                    slot_next[s] <= cap_out_qaddr;
                    slot_low[s]  <= cap_out_qaddr[QUARTER_W-1:0];
                    slot_bf16[s] <= cap_out_bf16;
                end else if (leave) begin
                    slot_next[s] <= next_new_s2;
                    slot_low[s]  <= low_new_s2;
                end
            end
        end
    endgenerate

endmodule
