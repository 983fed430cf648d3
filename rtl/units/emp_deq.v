// Dequantizer. Each row line is held next to the row's previous line, so a
// 64-byte window at the row's 4-byte start offset can be cut out of the pair
// and widened to FP32 lanes (a window is one chunk of BF16 or FP16, half a
// chunk of FP32 and two chunks of INT8). Every chunk then runs through a fixed
// multiply, add and multiply pipeline that applies the INT8 scale and bias and
// the weight, with identity operands where a step does not apply. The cores
// cannot stall, so a chunk enters only when the output buffer has a slot.
// Lines come in through a one-line skid entry, so deq_line_ready is a flop.
// Items of update jobs take the same path with no weight and leave for
// emp_upd instead of emp_red, with the state word of a UPD beside each chunk.
module emp_deq (
    clk,
    rst_n,
    rob_line_valid,
    deq_line_ready,
    rob_line_data,
    rob_line_meta,
    rob_line_first,
    rob_line_last,
    rob_line_sb,
    deq_chunk_valid,
    red_chunk_ready,
    deq_chunk_data,
    deq_chunk_meta,
    deq_chunk_index,
    deq_chunk_last,
    deq_uchunk_valid,
    upd_chunk_ready,
    deq_chunk_state
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Lines from emp_rob
    input wire rob_line_valid;
    output wire deq_line_ready;
    input wire [LINE_BITS-1:0] rob_line_data;
    input wire [RM_W-1:0] rob_line_meta;
    input wire rob_line_first;
    input wire rob_line_last;
    input wire rob_line_sb;

    // Chunks to emp_red
    output wire deq_chunk_valid;
    input wire red_chunk_ready;
    output wire [CHUNK_W-1:0] deq_chunk_data;
    output wire [RM_W-1:0] deq_chunk_meta;
    output wire [CHUNK_ID_W-1:0] deq_chunk_index;
    output wire deq_chunk_last;

    // Chunks to emp_upd, on the same payload
    output wire deq_uchunk_valid;
    input wire upd_chunk_ready;
    output wire [FP_W-1:0] deq_chunk_state;

    localparam HALF_LANES = LANES / 2;
    localparam WIN_W = 6;
    localparam OPS_W = 5;
    localparam LANE_CNT_W = 6;
    localparam SKIP_W = 4;
    localparam CHUNK_SHIFT = 5;
    localparam BUF_DEPTH = 16;
    localparam BUF_PTR_W = 4;
    localparam BUF_CNT_W = 5;
    localparam SIDE_W = FP_W + RM_W + CHUNK_ID_W + 1 + LANE_CNT_W;
    localparam MUL_LATENCY = 3;
    localparam ADD_LATENCY = 4;
    localparam INT8_W = 8;
    localparam [INT8_W-1:0] INT8_ONE = 8'd1;

    localparam [FP_W-1:0] FP32_ONE = 32'h3F80_0000;
    localparam [FP_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;
    localparam [FP_W-1:0] FP32_POS_INF = 32'h7F80_0000;

    genvar g;

    // Widening

    function [FP_W-1:0] widen_fp16;
        input [15:0] h;
        reg   [4:0]  e;
        reg   [9:0]  m;
        reg   [3:0]  lead;
        reg   [9:0]  frac;
        integer      k;
        begin
            e = h[14:10];
            m = h[9:0];
            lead = 4'd0;
            for (k = 0; k < 10; k = k + 1) begin
                if (m[k]) begin
                    lead = k[3:0];
                end
            end
            frac = m << (4'd10 - lead);
            if (e == 5'h1F) begin
                widen_fp16 = (m == 10'd0) ? (FP32_POS_INF | {h[15], 31'd0}) : FP32_QNAN;
            end else if (e != 5'd0) begin
                widen_fp16 = {h[15], {3'd0, e} + 8'd112, m, 13'd0};
            end else if (m == 10'd0) begin
                widen_fp16 = {h[15], 31'd0};
            end else begin
                // Subnormal: m * 2^-24 with its leading one at bit lead
                widen_fp16 = {h[15], 8'd103 + {4'd0, lead}, frac, 13'd0};
            end
        end
    endfunction

    function [FP_W-1:0] widen_bf16;
        input [15:0] h;
        begin
            if ((h[14:7] == 8'hFF) && (h[6:0] != 7'd0)) begin
                widen_bf16 = FP32_QNAN;
            end else begin
                widen_bf16 = {h, 16'd0};
            end
        end
    endfunction

    // Input skid entry
    // emp_rob pops its output queue with deq_line_ready in the same cycle, so
    // we drive it from flops. A line taken while the hold stage is busy waits
    // in the skid entry, and ready stays low until the entry moves on.
    reg                    running;
    reg                    skid_valid;
    reg  [LINE_BITS-1:0]   skid_data;
    reg  [RM_W-1:0]        skid_meta;
    reg                    skid_first;
    reg                    skid_last;
    reg                    skid_sb;

    wire                   in_take = rob_line_valid && deq_line_ready;
    wire                   line_valid = skid_valid || rob_line_valid;
    wire [LINE_BITS-1:0]   line_data = skid_valid ? skid_data : rob_line_data;
    wire [RM_W-1:0]        line_meta = skid_valid ? skid_meta : rob_line_meta;
    wire                   line_first = skid_valid ? skid_first : rob_line_first;
    wire                   line_last = skid_valid ? skid_last : rob_line_last;
    wire                   line_sb = skid_valid ? skid_sb : rob_line_sb;

    assign deq_line_ready = running && !skid_valid;

    always @(posedge clk) begin
        if (in_take) begin
            skid_data  <= rob_line_data;
            skid_meta  <= rob_line_meta;
            skid_first <= rob_line_first;
            skid_last  <= rob_line_last;
            skid_sb    <= rob_line_sb;
        end
    end

    // Line hold and row context

    reg                    hold_valid;
    reg  [LINE_BITS-1:0]   hold_data;
    reg  [RM_W-1:0]        hold_meta;
    reg                    hold_last;
    reg                    hold_sb;
    reg  [LINE_BITS-1:0]   prev_data;
    reg  [LINE_BITS-1:0]   sb_lo;
    reg  [LINE_BITS-1:0]   sb_hi;
    reg                    sb_seen;
    reg  [ROW_LINES_W-1:0] line_index;
    reg  [OPS_W-1:0]       op_count;

    reg  [KIND_W-1:0]      row_kind;
    reg                    row_upd;
    reg  [FMT_W-1:0]       row_fmt;
    reg  [DIM_W-1:0]       row_dim;
    reg  [SKIP_W-1:0]      row_skip;
    reg  [WIN_W-1:0]       row_windows;
    reg  [OPS_W-1:0]       row_chunks;
    reg  [FP_W-1:0]        row_scale;
    reg  [FP_W-1:0]        row_bias;
    reg  [FP_W-1:0]        row_weight;
    reg  [FP_W-1:0]        row_state;

    wire                   hold_free;
    wire                   line_take = line_valid && hold_free;
    wire                   row_start = line_take && line_first && !line_sb;

    // Row parameters from the first line's meta
    wire [KIND_W-1:0]      in_kind = line_meta[RM_KIND_LSB +: KIND_W];
    wire                   in_upd = line_meta[RM_UPD_BIT];
    wire                   in_state = (in_kind == KIND_UPD) && line_meta[RM_STATE_BIT];
    wire [FMT_W-1:0]       in_fmt = line_meta[RM_FMT_LSB +: FMT_W];
    wire [DIM_W-1:0]       in_dim = line_meta[RM_DIM_LSB +: DIM_W];
    wire [SKIP_W-1:0]      in_skip = line_meta[RM_SKIP_LSB +: SKIP_W];
    wire                   in_wsum = (line_meta[RM_MODE_LSB +: MODE_W] == MODE_WSUM);
    wire [DIM_W+1:0]       in_data_bytes = (in_fmt == FMT_FP32) ? {in_dim, 2'b00} :
                                           (in_fmt == FMT_INT8) ? {2'b00, in_dim} : {1'b0, in_dim, 1'b0};

    // Scale and bias follow the dim data bytes of the row
    wire [LINE_OFS_W-1:0]  in_sb_byte = {in_skip, 2'b00} + in_dim[LINE_OFS_W-1:0];
    wire [2*LINE_BITS-1:0] sb_pair = {sb_hi, sb_lo};
    wire [2*FP_W-1:0]      in_sb_word = sb_pair[{1'b0, in_sb_byte, 3'b000} +: 2*FP_W];

    // The state word of a UPD is the first word after the row's data bytes,
    // in the one sb line sent ahead of the row
    wire [SKIP_W-1:0]      in_state_slot = in_skip + in_data_bytes[LINE_OFS_W-1:2];
    wire [FP_W-1:0]        in_state_word = sb_lo[{in_state_slot, 5'd0} +: FP_W];

    // Row shape
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_kind    <= {KIND_W{1'b0}};
            row_upd     <= 1'b0;
            row_fmt     <= {FMT_W{1'b0}};
            row_dim     <= {DIM_W{1'b0}};
            row_skip    <= {SKIP_W{1'b0}};
            row_windows <= {WIN_W{1'b0}};
            row_chunks  <= {OPS_W{1'b0}};
        end else if (row_start) begin
            row_kind    <= in_kind;
            row_upd     <= in_upd;
            row_fmt     <= in_fmt;
            row_dim     <= in_dim;
            row_skip    <= in_skip;
            row_windows <= in_data_bytes[DIM_W+1:LINE_OFS_W] + (in_data_bytes[LINE_OFS_W-1:0] != 0);
            row_chunks  <= in_dim[DIM_W-1:CHUNK_SHIFT] + (in_dim[CHUNK_SHIFT-1:0] != 0);
        end
    end

    // Row factors and line data
    always @(posedge clk) begin
        if (row_start) begin
            row_scale   <= in_sb_word[FP_W-1:0];
            row_bias    <= in_sb_word[2*FP_W-1:FP_W];
            row_weight  <= (in_wsum && !in_upd) ? line_meta[RM_WEIGHT_LSB +: FP_W] : FP32_ONE;
            row_state   <= in_state ? in_state_word : {FP_W{1'b0}};
        end
        if (line_take && line_sb) begin
            if (sb_seen) begin
                sb_hi <= line_data;
            end else begin
                sb_lo <= line_data;
            end
        end
        if (line_take) begin
            hold_data <= line_data;
            hold_meta <= line_meta;
            hold_last <= line_last;
            hold_sb   <= line_sb;
        end
    end

    // Operations on the held line

    wire                   is_data = (row_kind == KIND_ROW) || (row_kind == KIND_GRAD) || (row_kind == KIND_UPD);
    wire                   is_zero = (row_kind == KIND_ZERO);
    wire                   is_marker = !is_data && !is_zero;
    wire                   is_skipped = is_zero && row_upd;
    wire                   shifted = (row_skip != {SKIP_W{1'b0}});
    wire [WIN_W-1:0]       line_window = {{(WIN_W-ROW_LINES_W){1'b0}}, line_index};

    // Window A ends in this line, window B starts in the row's last line
    wire [WIN_W-1:0]       win_a = shifted ? line_window - 1'b1 : line_window;
    wire                   win_a_valid = (!shifted || (line_index != {ROW_LINES_W{1'b0}})) && (win_a < row_windows);
    wire [WIN_W-1:0]       win_b = line_window;
    wire                   win_b_valid = shifted && hold_last && (win_b < row_windows);

    // An INT8 window holds two chunks unless the row ends in its first half
    wire [DIM_W+1:0]       win_a_elems = {win_a, {LINE_OFS_W{1'b0}}} + LANES[DIM_W+1:0];
    wire [DIM_W+1:0]       win_b_elems = {win_b, {LINE_OFS_W{1'b0}}} + LANES[DIM_W+1:0];
    wire                   win_a_two = (row_fmt == FMT_INT8) && ({2'b00, row_dim} > win_a_elems);
    wire                   win_b_two = (row_fmt == FMT_INT8) && ({2'b00, row_dim} > win_b_elems);
    wire [OPS_W-1:0]       ops_a = win_a_valid ? (win_a_two ? 5'd2 : 5'd1) : 5'd0;
    wire [OPS_W-1:0]       ops_b = win_b_valid ? (win_b_two ? 5'd2 : 5'd1) : 5'd0;

    wire [OPS_W-1:0]       ops_total = (hold_sb || is_skipped) ? 5'd0 : is_marker ? 5'd1 :
                                       is_zero ? row_chunks : ops_a + ops_b;
    wire                   op_in_b = (op_count >= ops_a);
    wire [WIN_W-1:0]       op_window = op_in_b ? win_b : win_a;
    wire                   op_sub = op_in_b ? (op_count != ops_a) : (op_count != 5'd0);
    wire                   op_final = (op_count + 1'b1 == ops_total);
    wire                   op_pending = hold_valid && (op_count < ops_total);

    reg  [CHUNK_ID_W-1:0]  op_chunk;
    reg                    op_emits;

    always @(*) begin
        op_emits = 1'b1;
        if (is_marker) begin
            op_chunk = {CHUNK_ID_W{1'b0}};
        end else if (is_zero) begin
            op_chunk = op_count[CHUNK_ID_W-1:0];
        end else begin
            case (row_fmt)
                FMT_FP32: begin
                    op_chunk = op_window[CHUNK_ID_W:1];
                    // The first half of an FP32 chunk waits in the lane register
                    op_emits = op_window[0] || (op_window == row_windows - 1'b1);
                end
                FMT_INT8: op_chunk = {op_window[CHUNK_ID_W-2:0], op_sub};
                default:  op_chunk = op_window[CHUNK_ID_W-1:0];
            endcase
        end
    end

    // Output buffer slots, allocated here and released at the output
    reg  [BUF_CNT_W-1:0]   buf_used;
    wire                   slot_free = (buf_used != BUF_DEPTH[BUF_CNT_W-1:0]);
    wire                   op_go = op_pending && (!op_emits || slot_free);
    wire                   alloc = op_go && op_emits;
    wire                   hold_done = hold_valid && ((ops_total == 5'd0) || (op_go && op_final));

    assign hold_free = running && (!hold_valid || hold_done);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running    <= 1'b0;
            skid_valid <= 1'b0;
            hold_valid <= 1'b0;
            sb_seen    <= 1'b0;
            line_index <= {ROW_LINES_W{1'b0}};
            op_count   <= {OPS_W{1'b0}};
        end else begin
            running    <= 1'b1;
            skid_valid <= (skid_valid || in_take) && !hold_free;
            if (line_take) begin
                hold_valid <= 1'b1;
            end else if (hold_done) begin
                hold_valid <= 1'b0;
            end
            if (line_take) begin
                sb_seen <= line_sb;
                if (!line_sb) begin
                    line_index <= line_first ? {ROW_LINES_W{1'b0}} : line_index + 1'b1;
                end
            end
            if (hold_done) begin
                op_count <= {OPS_W{1'b0}};
            end else if (op_go) begin
                op_count <= op_count + 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (hold_done && !hold_sb) begin
            prev_data <= hold_data;
        end
    end

    // Window cut and widening into the lane register

    wire [LINE_BITS-1:0]   pair_lo = (shifted && !op_in_b) ? prev_data : hold_data;
    wire [LINE_BITS-1:0]   pair_hi = op_in_b ? {LINE_BITS{1'b0}} : hold_data;
    wire [2*LINE_BITS-1:0] pair = {pair_hi, pair_lo};
    wire [LINE_BITS-1:0]   window = pair[{1'b0, row_skip, 5'd0} +: LINE_BITS];

    reg                    x_valid;
    reg  [CHUNK_W-1:0]     x_lanes;
    reg                    x_int8;
    reg  [FP_W-1:0]        x_scale;
    reg  [FP_W-1:0]        x_add_b;
    reg  [FP_W-1:0]        x_weight;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            x_valid <= 1'b0;
        end else begin
            x_valid <= alloc;
        end
    end

    always @(posedge clk) begin : b_lanes
        integer i;

        if (op_go) begin
            for (i = 0; i < LANES; i = i + 1) begin
                if (is_marker || is_zero) begin
                    x_lanes[i*FP_W+:FP_W] <= {FP_W{1'b0}};
                end else begin
                    case (row_fmt)
                        FMT_FP16: x_lanes[i*FP_W +: FP_W] <= widen_fp16(window[i*16 +: 16]);
                        FMT_BF16: x_lanes[i*FP_W +: FP_W] <= widen_bf16(window[i*16 +: 16]);
                        FMT_INT8: x_lanes[i*FP_W +: FP_W] <= {{(FP_W-INT8_W){1'b0}}, window[(op_sub ? LANES * 8 : 0) + i*8 +: 8]};
                        default: begin
                            if ((i >= HALF_LANES) == op_window[0]) begin
                                x_lanes[i*FP_W+:FP_W] <= window[(i%HALF_LANES)*FP_W+:FP_W];
                            end
                        end
                    endcase
                end
            end
            x_int8   <= !is_zero && (row_fmt == FMT_INT8);
            x_scale  <= row_scale;
            x_add_b  <= (!is_zero && (row_fmt == FMT_INT8)) ? row_bias : FP32_NEG_ZERO;
            x_weight <= row_weight;
        end
    end

    // Scale, bias and weight

    reg  [MUL_LATENCY*FP_W-1:0]               add_b_pipe;
    reg  [(MUL_LATENCY+ADD_LATENCY)*FP_W-1:0] weight_pipe;

    always @(posedge clk) begin
        add_b_pipe  <= {add_b_pipe[(MUL_LATENCY-1)*FP_W-1:0], x_add_b};
        weight_pipe <= {weight_pipe[(MUL_LATENCY+ADD_LATENCY-1)*FP_W-1:0], x_weight};
    end

    wire [FP_W-1:0]        add_b = add_b_pipe[(MUL_LATENCY-1)*FP_W +: FP_W];
    wire [FP_W-1:0]        weight_b = weight_pipe[(MUL_LATENCY+ADD_LATENCY-1)*FP_W +: FP_W];

    wire [LANES-1:0]       scaled_valid;
    wire [CHUNK_W-1:0]     scaled;
    wire [LANES-1:0]       biased_valid;
    wire [CHUNK_W-1:0]     biased;
    wire [LANES-1:0]       weighted_valid;
    wire [CHUNK_W-1:0]     weighted;

    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_lane
            wire [FP_W-1:0] lane_x = x_lanes[g*FP_W +: FP_W];

            // Other formats multiply x by 1, which also makes every NaN canonical
            wire [INT8_W-1:0] scale_q = x_int8 ? lane_x[INT8_W-1:0] : INT8_ONE;
            wire [FP_W-1:0]   scale_b = x_int8 ? x_scale : lane_x;

            emp_i8f32_mul u_scale (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (x_valid),
                .q        (scale_q),
                .b        (scale_b),
                .out_valid(scaled_valid[g]),
                .prod     (scaled[g*FP_W+:FP_W])
            );

            emp_fp32_add u_bias (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (scaled_valid[g]),
                .a        (scaled[g*FP_W+:FP_W]),
                .b        (add_b),
                .out_valid(biased_valid[g]),
                .sum      (biased[g*FP_W+:FP_W])
            );

            emp_fp32_mul u_weight (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (biased_valid[g]),
                .a        (biased[g*FP_W+:FP_W]),
                .b        (weight_b),
                .out_valid(weighted_valid[g]),
                .prod     (weighted[g*FP_W+:FP_W])
            );
        end
    endgenerate

    // Output buffer
    // Side fields are written to flops at allocation and data to the RAM at
    // the pipe exit. The RAM read register is the output stage, because the
    // wrapper holds read data until the next read, so we read the next entry
    // only when the output is empty or being taken.
    reg  [BUF_DEPTH*SIDE_W-1:0]  side_mem;
    reg  [BUF_PTR_W-1:0]         alloc_ptr;
    reg  [BUF_PTR_W-1:0]         exit_ptr;
    reg  [BUF_PTR_W-1:0]         read_ptr;
    reg  [BUF_CNT_W-1:0]         buf_done;
    reg                          out_valid;
    reg  [SIDE_W-1:0]            out_side;
    wire [CHUNK_W-1:0]           out_data;

    wire                   out_upd = out_side[SIDE_W-FP_W-RM_W+RM_UPD_BIT];
    wire                   out_ready = out_upd ? upd_chunk_ready : red_chunk_ready;
    wire                   exit_valid = &weighted_valid;
    wire                   out_take = out_valid && out_ready;
    wire [BUF_CNT_W-1:0]   stored = buf_done - {{(BUF_CNT_W-1){1'b0}}, out_valid};
    wire                   read_go = (stored != {BUF_CNT_W{1'b0}}) && (!out_valid || out_ready);

    // Lanes that hold elements of the row
    wire [DIM_W:0]         op_first_elem = {2'b00, op_chunk, {CHUNK_SHIFT{1'b0}}};
    wire [DIM_W:0]         op_elems_left = {1'b0, row_dim} - op_first_elem;
    wire [LANE_CNT_W-1:0]  op_lanes = is_marker ? {LANE_CNT_W{1'b0}} :
                                      (op_elems_left > LANES) ? LANES[LANE_CNT_W-1:0] :
                                      op_elems_left[LANE_CNT_W-1:0];
    wire                   op_last_chunk = is_marker || ({1'b0, op_chunk} == row_chunks - 1'b1);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alloc_ptr <= {BUF_PTR_W{1'b0}};
            exit_ptr  <= {BUF_PTR_W{1'b0}};
            read_ptr  <= {BUF_PTR_W{1'b0}};
            buf_used  <= {BUF_CNT_W{1'b0}};
            buf_done  <= {BUF_CNT_W{1'b0}};
            out_valid <= 1'b0;
        end else begin
            if (alloc) begin
                alloc_ptr <= alloc_ptr + 1'b1;
            end
            if (exit_valid) begin
                exit_ptr <= exit_ptr + 1'b1;
            end
            if (read_go) begin
                read_ptr <= read_ptr + 1'b1;
            end
            if (read_go) begin
                out_valid <= 1'b1;
            end else if (out_take) begin
                out_valid <= 1'b0;
            end
            if (alloc && !out_take) begin
                buf_used <= buf_used + 1'b1;
            end else if (out_take && !alloc) begin
                buf_used <= buf_used - 1'b1;
            end
            if (exit_valid && !out_take) begin
                buf_done <= buf_done + 1'b1;
            end else if (out_take && !exit_valid) begin
                buf_done <= buf_done - 1'b1;
            end
        end
    end

    always @(posedge clk) begin : b_side
        integer i;

        for (i = 0; i < BUF_DEPTH; i = i + 1) begin
            if (alloc && (alloc_ptr == i[BUF_PTR_W-1:0])) begin
                side_mem[i*SIDE_W+:SIDE_W] <= {row_state, hold_meta, op_chunk, op_last_chunk, op_lanes};
            end
        end
        if (read_go) begin
            out_side <= side_mem[read_ptr*SIDE_W+:SIDE_W];
        end
    end

    emp_ram_1r1w #(
        .WIDTH (CHUNK_W),
        .DEPTH (BUF_DEPTH),
        .ADDR_W(BUF_PTR_W)
    ) u_out_ram (
        .clk  (clk),
        .re   (read_go),
        .raddr(read_ptr),
        .rdata(out_data),
        .we   (exit_valid),
        .waddr(exit_ptr),
        .wdata(weighted)
    );

    wire [LANE_CNT_W-1:0] out_lanes = out_side[LANE_CNT_W-1:0];

    assign deq_chunk_valid  = out_valid && !out_upd;
    assign deq_uchunk_valid = out_valid && out_upd;
    assign deq_chunk_state  = out_side[SIDE_W-1 -: FP_W];
    assign deq_chunk_meta   = out_side[SIDE_W-FP_W-1 -: RM_W];
    assign deq_chunk_index = out_side[LANE_CNT_W+1 +: CHUNK_ID_W];
    assign deq_chunk_last  = out_side[LANE_CNT_W];

    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_mask
            assign deq_chunk_data[g*FP_W+:FP_W] = (g < out_lanes) ? out_data[g*FP_W+:FP_W] : {FP_W{1'b0}};
        end
    endgenerate

endmodule
