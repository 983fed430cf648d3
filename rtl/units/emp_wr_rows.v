// Update row packer of the writer. Groups of updated elements from emp_upd are
// rounded to the row's format, rotated to the row's word offset and merged into
// 64-byte beats with a strobe bit per 4-byte word, the Adagrad state word after
// the last element. A row is one burst, closed at its last beat, or two when a
// beat ends a 4 KB page. FAULT and END items go to the job table.
module emp_wr_rows (
    clk,
    rst_n,
    upd_out_valid,
    wr_upd_ready,
    upd_out_data,
    upd_out_meta,
    upd_out_index,
    upd_out_last,
    upd_out_state,
    beat_push,
    beat_space,
    beat_data,
    beat_mask,
    burst_push,
    burst_space,
    burst_jslot,
    burst_line,
    burst_len,
    burst_ent,
    burst_row_end,
    burst_whole,
    fault_push,
    fault_ready,
    fault_jslot,
    fault_code,
    fault_detail,
    fault_entry,
    end_push,
    end_jslot,
    end_entry
);

    `include "emp_defs.vh"

    localparam WORDS = LINE_BYTES / 4;
    localparam WORD_W = 4;
    localparam HALF_W = 16;
    localparam SPAN_W = 6;
    localparam ROW_LEN_W = 6;
    localparam PAGE_LINE_W = PAGE_OFS_W - LINE_OFS_W;
    localparam SKID_W = KIND_W + JSLOT_W + 1 + UPD_GROUP_W + LINE_BITS + FP_W + FMT_W + 1 + 1 +
                        ENT_W + DETAIL_W + CODE_W + IDX_ENTRY_W;
    localparam SKID_DEPTH = 2;
    localparam SKID_CNT_W = 2;
    localparam FP16_INF = 15'h7C00;
    localparam [7:0] FP16_MIN_NORMAL_EXP = 113;
    localparam [7:0] FP16_OVERFLOW_EXP = 143;
    localparam [7:0] FP16_HALF_UNIT_EXP = 112;
    localparam [7:0] FP16_LOST_EXP = 101;
    localparam [SPAN_W-1:0] LINE_WORDS = 6'd16;

    input wire clk;
    input wire rst_n;

    // Updated rows and job markers
    input wire upd_out_valid;
    output wire wr_upd_ready;
    input wire [LINE_BITS-1:0] upd_out_data;
    input wire [RM_W-1:0] upd_out_meta;
    input wire [UPD_GROUP_W-1:0] upd_out_index;
    input wire upd_out_last;
    input wire [FP_W-1:0] upd_out_state;

    // Beats with a strobe bit per word
    output wire beat_push;
    input wire beat_space;
    output wire [LINE_BITS-1:0] beat_data;
    output wire [WORDS-1:0] beat_mask;

    // Closed row bursts
    output wire burst_push;
    input wire burst_space;
    output wire [JSLOT_W-1:0] burst_jslot;
    output wire [LINE_ADDR_W-1:0] burst_line;
    output wire [ROW_LEN_W-1:0] burst_len;
    output wire [ENT_W-1:0] burst_ent;
    output wire burst_row_end;
    output wire burst_whole;

    // Job fault record
    output wire fault_push;
    input wire fault_ready;
    output wire [JSLOT_W-1:0] fault_jslot;
    output wire [CODE_W-1:0] fault_code;
    output wire [DETAIL_W-1:0] fault_detail;
    output wire [IDX_ENTRY_W-1:0] fault_entry;

    // Job end
    output wire end_push;
    output wire [JSLOT_W-1:0] end_jslot;
    output wire [IDX_ENTRY_W-1:0] end_entry;

    // BF16 round to nearest even, every NaN to the canonical one
    function [HALF_W-1:0] round_bf16;
        input [FP_W-1:0] value;
        reg              is_nan;
        reg              round_up;
        begin
            is_nan     = (value[30:23] == 8'hFF) && (value[22:0] != 23'd0);
            round_up   = value[15] && (value[16] || (value[14:0] != 15'd0));
            round_bf16 = is_nan ? BF16_QNAN : value[31:16] + {{(HALF_W - 1) {1'b0}}, round_up};
        end
    endfunction

    // FP16 round to nearest even. A carry out of the significand moves into
    // the exponent, which also takes the largest finite value to infinity.
    // Below the normal range the significand is shifted to units of 2^-24, so
    // aligned[35:26] is the subnormal and aligned[25] its round bit, and an
    // exponent of 101 or less leaves only sticky bits.
    function [HALF_W-1:0] round_fp16;
        input [FP_W-1:0] value;
        reg [7:0] exponent;
        reg [3:0] shift;
        reg [35:0] aligned;
        reg [HALF_W-1:0] truncated;
        reg round_up;
        begin
            exponent = value[30:23];
            if (exponent >= FP16_HALF_UNIT_EXP) begin
                shift = 4'd0;
            end else if (exponent <= FP16_LOST_EXP) begin
                shift = 4'd11;
            end else begin
                shift = FP16_HALF_UNIT_EXP[3:0] - exponent[3:0];
            end
            aligned = {exponent != 8'd0, value[22:0], 12'd0} >> shift;

            // The FP16 exponent is exponent - 112, and 112 is 16 modulo 32
            if (exponent >= FP16_MIN_NORMAL_EXP) begin
                truncated = {value[31], exponent[4:0] - 5'd16, value[22:13]};
                round_up  = value[12] && (value[13] || (value[11:0] != 12'd0));
            end else begin
                truncated = {value[31], 5'd0, aligned[35:26]};
                round_up  = aligned[25] && (aligned[26] || (aligned[24:0] != 25'd0));
            end

            if (exponent == 8'hFF) begin
                round_fp16 = (value[22:0] != 23'd0) ? FP16_QNAN : {value[31], FP16_INF};
            end else if (exponent >= FP16_OVERFLOW_EXP) begin
                round_fp16 = {value[31], FP16_INF};
            end else begin
                round_fp16 = truncated + {{(HALF_W - 1) {1'b0}}, round_up};
            end
        end
    endfunction

    // Stage 1: skid buffer
    wire                   fire_s2;
    reg                    valid_s2;
    wire                   advance_s1 = !valid_s2 || fire_s2;

    wire                   valid_s1;
    wire [SKID_W-1:0]      skid_out;
    wire [SKID_CNT_W-1:0]  skid_used;
    wire                   unused_skid_in_ready;
    reg                    rows_live;

    assign wr_upd_ready = rows_live && (skid_used != SKID_DEPTH[SKID_CNT_W-1:0]);

    wire [SKID_W-1:0] skid_in = {
        upd_out_meta[RM_KIND_LSB+:KIND_W],
        upd_out_meta[RM_JSLOT_LSB+:JSLOT_W],
        upd_out_last,
        upd_out_index,
        upd_out_data,
        upd_out_state,
        upd_out_meta[RM_FMT_LSB+:FMT_W],
        upd_out_meta[RM_DIM_LSB+3],
        upd_out_meta[RM_STATE_BIT],
        upd_out_meta[RM_ENT_LSB+:ENT_W],
        upd_out_meta[RM_DETAIL_LSB+:DETAIL_W],
        upd_out_meta[RM_CODE_LSB+:CODE_W],
        upd_out_meta[RM_ENTRY_LSB+:IDX_ENTRY_W]
    };

    emp_fifo #(
        .WIDTH(SKID_W),
        .DEPTH(SKID_DEPTH),
        .CNT_W(SKID_CNT_W)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (upd_out_valid && wr_upd_ready),
        .in_ready (unused_skid_in_ready),
        .in_data  (skid_in),
        .out_valid(valid_s1),
        .out_ready(advance_s1),
        .out_data (skid_out),
        .count    (skid_used)
    );

    localparam ENTRY_POS = 0;
    localparam CODE_POS = ENTRY_POS + IDX_ENTRY_W;
    localparam DETAIL_POS = CODE_POS + CODE_W;
    localparam ENT_POS = DETAIL_POS + DETAIL_W;
    localparam STATE_BIT_POS = ENT_POS + ENT_W;
    localparam DIM_POS = STATE_BIT_POS + 1;
    localparam FMT_POS = DIM_POS + 1;
    localparam STATE_POS = FMT_POS + FMT_W;
    localparam DATA_POS = STATE_POS + FP_W;
    localparam INDEX_POS = DATA_POS + LINE_BITS;
    localparam LAST_POS = INDEX_POS + UPD_GROUP_W;
    localparam JSLOT_POS = LAST_POS + 1;
    localparam KIND_POS = JSLOT_POS + JSLOT_W;

    wire [KIND_W-1:0]      kind_s1      = skid_out[KIND_POS+:KIND_W];
    wire [JSLOT_W-1:0]     jslot_s1     = skid_out[JSLOT_POS+:JSLOT_W];
    wire                   last_s1      = skid_out[LAST_POS];
    wire [UPD_GROUP_W-1:0] index_s1     = skid_out[INDEX_POS+:UPD_GROUP_W];
    wire [LINE_BITS-1:0]   data_s1      = skid_out[DATA_POS+:LINE_BITS];
    wire [FP_W-1:0]        state_s1     = skid_out[STATE_POS+:FP_W];
    wire [FMT_W-1:0]       fmt_s1       = skid_out[FMT_POS+:FMT_W];
    wire                   odd_dim_s1   = skid_out[DIM_POS];
    wire                   has_state_s1 = skid_out[STATE_BIT_POS];
    wire [ENT_W-1:0]       ent_s1       = skid_out[ENT_POS+:ENT_W];
    wire [DETAIL_W-1:0]    detail_s1    = skid_out[DETAIL_POS+:DETAIL_W];
    wire [CODE_W-1:0]      code_s1      = skid_out[CODE_POS+:CODE_W];
    wire [IDX_ENTRY_W-1:0] entry_s1     = skid_out[ENTRY_POS+:IDX_ENTRY_W];

    wire                   row_item_s1  = (kind_s1 != KIND_FAULT) && (kind_s1 != KIND_END);
    wire                   narrow_s1    = (fmt_s1 != FMT_FP32);
    wire                   take_s1      = valid_s1 && advance_s1;

    // Round to the row's format
    reg  [LINE_BITS-1:0]   group_s1;
    integer                element;

    always @(*) begin
        group_s1 = data_s1;
        if (narrow_s1) begin
            group_s1 = {LINE_BITS{1'b0}};
            for (element = 0; element < UPD_LANES; element = element + 1) begin
                if (fmt_s1 == FMT_FP16) begin
                    group_s1[element*HALF_W+:HALF_W] = round_fp16(data_s1[element*FP_W+:FP_W]);
                end else begin
                    group_s1[element*HALF_W+:HALF_W] = round_bf16(data_s1[element*FP_W+:FP_W]);
                end
            end
        end
    end

    // Position of the group. A dimension that is an odd multiple of 8 leaves
    // the last group half full.
    wire [WORD_W-1:0] offset_s1 = detail_s1[LINE_OFS_W-1:2];
    wire              half_s1   = last_s1 && odd_dim_s1;
    wire [SPAN_W-1:0] words_s1  = narrow_s1 ? (half_s1 ? 6'd4 : 6'd8) : (half_s1 ? 6'd8 : 6'd16);
    wire [WORD_W-1:0] rotate_s1 = narrow_s1 ? offset_s1 + {index_s1[0], 3'd0} : offset_s1;

    // Stage 2 registers
    reg                    row_item_s2;
    reg                    fault_item_s2;
    reg  [JSLOT_W-1:0]     jslot_s2;
    reg                    first_s2;
    reg                    last_s2;
    reg  [LINE_BITS-1:0]   group_s2;
    reg  [FP_W-1:0]        state_s2;
    reg                    has_state_s2;
    reg  [ENT_W-1:0]       ent_s2;
    reg  [DETAIL_W-1:0]    detail_s2;
    reg  [CODE_W-1:0]      code_s2;
    reg  [IDX_ENTRY_W-1:0] entry_s2;
    reg  [WORD_W-1:0]      rotate_s2;
    reg  [SPAN_W-1:0]      words_s2;

    // Open beat, open burst and the second step of a row's last group
    reg  [LINE_BITS-1:0]   open_data;
    reg  [WORDS-1:0]       open_mask;
    reg  [LINE_ADDR_W-1:0] open_line;
    reg                    burst_open;
    reg  [LINE_ADDR_W-1:0] burst_start;
    reg  [ROW_LEN_W-1:0]   burst_beats;
    reg                    row_split;
    reg                    second_step;

    // Stage 2: rotate the group to its words and merge
    reg  [LINE_BITS-1:0]   rotated_s2;
    reg  [WORD_W-1:0]      source_word;
    integer                word;

    always @(*) begin
        for (word = 0; word < WORDS; word = word + 1) begin
            source_word = word[WORD_W-1:0] - rotate_s2;
            rotated_s2[word*FP_W+:FP_W] = group_s2[source_word*FP_W+:FP_W];
        end
    end

    wire [SPAN_W-1:0] span_end_s2 = {2'b00, rotate_s2} + words_s2;
    wire              add_state_s2 = last_s2 && has_state_s2;
    wire [SPAN_W-1:0] row_end_s2   = span_end_s2 + {{(SPAN_W - 1) {1'b0}}, add_state_s2};

    reg  [WORDS-1:0]     in_current;
    reg  [WORDS-1:0]     in_next;
    reg  [WORDS-1:0]     state_current;
    reg  [WORDS-1:0]     state_next;
    reg  [LINE_BITS-1:0] current_data;
    reg  [SPAN_W-1:0]    position;
    reg  [LINE_BITS-1:0] next_data;
    integer              slot;

    always @(*) begin
        for (slot = 0; slot < WORDS; slot = slot + 1) begin
            position            = slot[SPAN_W-1:0];
            in_current[slot]    = (position >= {2'b00, rotate_s2}) && (position < span_end_s2);
            in_next[slot]       = (position + LINE_WORDS < span_end_s2);
            state_current[slot] = add_state_s2 && (position == span_end_s2);
            state_next[slot]    = add_state_s2 && (position + LINE_WORDS == span_end_s2);
            current_data[slot*FP_W+:FP_W] = in_current[slot] ? rotated_s2[slot*FP_W+:FP_W] :
                                            state_current[slot] ? state_s2 : open_data[slot*FP_W+:FP_W];
            next_data[slot*FP_W+:FP_W] = state_next[slot] ? state_s2 : rotated_s2[slot*FP_W+:FP_W];
        end
    end

    wire [WORDS-1:0]       held_mask    = first_s2 ? {WORDS{1'b0}} : open_mask;
    wire [WORDS-1:0]       current_mask = held_mask | in_current | state_current;
    wire [WORDS-1:0]       next_mask    = in_next | state_next;
    wire [LINE_ADDR_W-1:0] line_s2      = first_s2 ? detail_s2[ADDR_W-1:LINE_OFS_W] : open_line;

    // A last group that reaches past its line takes two steps: the full beat
    // first, then the rest of the row as the final beat.
    wire two_steps_s2 = row_item_s2 && last_s2 && (row_end_s2 > LINE_WORDS);
    wire final_s2     = row_item_s2 && last_s2 && (!two_steps_s2 || second_step);
    wire emit_s2      = row_item_s2 && (second_step || last_s2 || (span_end_s2 >= LINE_WORDS));

    wire [LINE_ADDR_W-1:0] emit_line = second_step ? open_line : line_s2;
    wire                   page_end  = &emit_line[PAGE_LINE_W-1:0];
    wire                   close_s2  = emit_s2 && (final_s2 || page_end);
    wire [ROW_LEN_W-1:0]   beats_after = (burst_open ? burst_beats : {ROW_LEN_W{1'b0}}) + 1'b1;

    wire step_s2 = valid_s2 &&
                   (!emit_s2 || beat_space) &&
                   (!close_s2 || burst_space) &&
                   (!fault_item_s2 || fault_ready);

    assign fire_s2 = step_s2 && (!two_steps_s2 || second_step);

    assign beat_push = step_s2 && emit_s2;
    assign beat_data = second_step ? next_data : current_data;
    assign beat_mask = second_step ? next_mask : current_mask;

    assign burst_push    = step_s2 && close_s2;
    assign burst_jslot   = jslot_s2;
    assign burst_line    = burst_open ? burst_start : emit_line;
    assign burst_len     = beats_after - 1'b1;
    assign burst_ent     = ent_s2;
    assign burst_row_end = final_s2;
    assign burst_whole   = final_s2 && !row_split;

    assign fault_push   = fire_s2 && fault_item_s2;
    assign fault_jslot  = jslot_s2;
    assign fault_code   = code_s2;
    assign fault_detail = detail_s2;
    assign fault_entry  = entry_s2;

    assign end_push  = fire_s2 && !row_item_s2 && !fault_item_s2;
    assign end_jslot = jslot_s2;
    assign end_entry = entry_s2;

    // Pipeline control
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rows_live   <= 1'b0;
            valid_s2    <= 1'b0;
            second_step <= 1'b0;
            burst_open  <= 1'b0;
            row_split   <= 1'b0;
            open_mask   <= {WORDS{1'b0}};
        end else begin
            rows_live <= 1'b1;

            if (advance_s1) begin
                valid_s2 <= valid_s1;
            end

            if (step_s2) begin
                second_step <= two_steps_s2 && !second_step;
            end

            if (step_s2 && emit_s2) begin
                burst_open <= !close_s2;
            end

            if (step_s2 && close_s2) begin
                row_split <= !final_s2;
            end

            if (step_s2 && row_item_s2) begin
                if (final_s2) begin
                    open_mask <= {WORDS{1'b0}};
                end else if (emit_s2) begin
                    open_mask <= next_mask;
                end else begin
                    open_mask <= current_mask;
                end
            end
        end
    end

    // Payload registers
    always @(posedge clk) begin
        if (take_s1) begin
            row_item_s2   <= row_item_s1;
            fault_item_s2 <= (kind_s1 == KIND_FAULT);
            jslot_s2      <= jslot_s1;
            first_s2      <= row_item_s1 && (index_s1 == {UPD_GROUP_W{1'b0}});
            last_s2       <= last_s1;
            group_s2      <= group_s1;
            state_s2      <= state_s1;
            has_state_s2  <= has_state_s1;
            ent_s2        <= ent_s1;
            detail_s2     <= detail_s1;
            code_s2       <= code_s1;
            entry_s2      <= entry_s1;
            rotate_s2     <= rotate_s1;
            words_s2      <= words_s1;
        end

        if (step_s2 && row_item_s2) begin
            if (emit_s2) begin
                open_data <= next_data;
                open_line <= emit_line + 1'b1;
            end else begin
                open_data <= current_data;
                open_line <= line_s2;
            end
        end

        if (step_s2 && emit_s2 && !close_s2) begin
            burst_start <= burst_open ? burst_start : emit_line;
            burst_beats <= beats_after;
        end
    end

endmodule
