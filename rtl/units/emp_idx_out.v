// Row item output. One walker item is taken per cycle, round robin between
// queues that have room. A ROW, GRAD or UPD gets its address base + index *
// stride from a two-stage 32 x 20 multiply, then skip, nlines and split. Every queue has a
// four-entry buffer, enough for one item per cycle through the two stages.
// A pop from emp_sched is only registered and shifts the buffer in the next
// cycle, while idx_row_* already shows the entry behind the popped one.
// While a queue's abort stop is up, a read at the head is shown as
// FAULT(ABORTED) at its own position, and once that is popped the rest of its
// job up to the END is dropped here.
module emp_idx_out (
    clk,
    rst_n,
    item_valid,
    item_grant,
    item_meta,
    item_base,
    item_stride,
    abort,
    idx_row_valid,
    idx_row_meta,
    idx_row_addr,
    idx_row_split,
    sched_row_pop
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire [NUM_QUEUES-1:0] item_valid;
    output wire [NUM_QUEUES-1:0] item_grant;
    input wire [NUM_QUEUES*RM_W-1:0] item_meta;
    input wire [NUM_QUEUES*ADDR_W-1:0] item_base;
    input wire [NUM_QUEUES*STRIDE_W-1:0] item_stride;
    input wire [NUM_QUEUES-1:0] abort;
    output wire [NUM_QUEUES-1:0] idx_row_valid;
    output wire [NUM_QUEUES*RM_W-1:0] idx_row_meta;
    output wire [NUM_QUEUES*ADDR_W-1:0] idx_row_addr;
    output wire [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    input wire [NUM_QUEUES-1:0] sched_row_pop;

    localparam ROWQ_DEPTH = 4;
    localparam ROWQ_CNT_W = 3;
    localparam ROWQ_W = RM_W + ROW_LINES_W;
    localparam HALF_W = 16;
    localparam PROD_W = HALF_W + STRIDE_W;
    localparam ROW_BYTES_W = 12;
    localparam LINE_SUM_W = ROW_BYTES_W;
    localparam PAGE_LINES_W = PAGE_OFS_W - LINE_OFS_W + 1;
    localparam [PAGE_LINES_W-1:0] PAGE_LINES = 7'd64;
    localparam [ROW_BYTES_W-1:0] INT8_TAIL_BYTES = 12'd8;
    localparam [ROW_BYTES_W-1:0] STATE_WORD_BYTES = STATE_BYTES;
    localparam [FP_W-1:0] FP32_ONE = 32'h3F80_0000;
    localparam [ROW_LINES_W-1:0] ONE_LINE = 1;

    reg                    s1_valid;
    reg  [QUEUE_W-1:0]     s1_queue;
    reg  [RM_W-1:0]        s1_meta;
    reg  [ADDR_W-1:0]      s1_base;
    reg  [STRIDE_W-1:0]    s1_stride;
    reg                    s2_valid;
    reg  [QUEUE_W-1:0]     s2_queue;
    reg  [RM_W-1:0]        s2_meta;
    reg  [ADDR_W-1:0]      s2_base;
    reg  [PROD_W-1:0]      s2_prod_lo;
    reg  [ADDR_W-HALF_W-1:0] s2_prod_hi;
    reg  [ROW_BYTES_W-1:0] s2_row_bytes;

    wire [NUM_QUEUES-1:0]            credit;
    wire [NUM_QUEUES*ROWQ_CNT_W-1:0] count_all;
    wire                             grant_any;

    // Room counts items already in the two address stages
    genvar g;
    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_credit
            wire [ROWQ_CNT_W:0] held = {1'b0, count_all[g*ROWQ_CNT_W+:ROWQ_CNT_W]} +
                                       {{ROWQ_CNT_W{1'b0}}, s1_valid && (s1_queue == g)} +
                                       {{ROWQ_CNT_W{1'b0}}, s2_valid && (s2_queue == g)};
            assign credit[g] = (held < ROWQ_DEPTH);
        end
    endgenerate

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (item_valid & credit),
        .advance(grant_any),
        .grant  (item_grant),
        .any    (grant_any)
    );

    // Granted item
    reg [QUEUE_W-1:0]  pick_queue;
    reg [RM_W-1:0]     pick_meta;
    reg [ADDR_W-1:0]   pick_base;
    reg [STRIDE_W-1:0] pick_stride;
    integer q;
    always @(*) begin
        pick_queue = {QUEUE_W{1'b0}};
        pick_meta = {RM_W{1'b0}};
        pick_base = {ADDR_W{1'b0}};
        pick_stride = {STRIDE_W{1'b0}};
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin
            pick_queue = pick_queue | ({QUEUE_W{item_grant[q]}} & q[QUEUE_W-1:0]);
            pick_meta = pick_meta | ({RM_W{item_grant[q]}} & item_meta[q*RM_W+:RM_W]);
            pick_base = pick_base | ({ADDR_W{item_grant[q]}} & item_base[q*ADDR_W+:ADDR_W]);
            pick_stride = pick_stride | ({STRIDE_W{item_grant[q]}} & item_stride[q*STRIDE_W+:STRIDE_W]);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            s1_valid <= 1'b0;
            s2_valid <= 1'b0;
        end else begin
            s1_valid <= grant_any;
            s2_valid <= s1_valid;
        end
    end

    // Stage 1 to 2: partial products and row size
    wire [HALF_W-1:0]      s1_index_lo = s1_meta[RM_DETAIL_LSB+:HALF_W];
    wire [HALF_W-1:0]      s1_index_hi = s1_meta[RM_DETAIL_LSB+HALF_W+:HALF_W];
    wire [DIM_W-1:0]       s1_dim = s1_meta[RM_DIM_LSB+:DIM_W];
    wire [FMT_W-1:0]       s1_fmt = s1_meta[RM_FMT_LSB+:FMT_W];
    wire                   s1_state = (s1_meta[RM_KIND_LSB+:KIND_W] == KIND_UPD) && s1_meta[RM_STATE_BIT];
    reg  [ROW_BYTES_W-1:0] s1_elem_bytes;
    always @(*) begin
        case (s1_fmt)
            FMT_FP32: s1_elem_bytes = {s1_dim, 2'b00};
            FMT_INT8: s1_elem_bytes = {2'b00, s1_dim} + INT8_TAIL_BYTES;
            default:  s1_elem_bytes = {1'b0, s1_dim, 1'b0};
        endcase
    end

    // An Adagrad row is read with its state word
    wire [ROW_BYTES_W-1:0] s1_row_bytes = s1_elem_bytes + (s1_state ? STATE_WORD_BYTES : {ROW_BYTES_W{1'b0}});

    // Product bits at and above 2^48 fall outside the address
    wire [PROD_W-1:0] s1_prod_hi = {{STRIDE_W{1'b0}}, s1_index_hi} * {{HALF_W{1'b0}}, s1_stride};

    always @(posedge clk) begin
        s1_queue <= pick_queue;
        s1_meta <= pick_meta;
        s1_base <= pick_base;
        s1_stride <= pick_stride;
        s2_queue <= s1_queue;
        s2_meta <= s1_meta;
        s2_base <= s1_base;
        s2_prod_lo <= {{STRIDE_W{1'b0}}, s1_index_lo} * {{HALF_W{1'b0}}, s1_stride};
        s2_prod_hi <= s1_prod_hi[ADDR_W-HALF_W-1:0];
        s2_row_bytes <= s1_row_bytes;
    end

    // Stage 2: address sum, line count and 4 KB split
    wire [ADDR_W-1:0] s2_addr = s2_base + {{(ADDR_W - PROD_W) {1'b0}}, s2_prod_lo} +
                                {s2_prod_hi, {HALF_W{1'b0}}};
    // The page offset only needs the low product, so it runs beside the wide sum
    wire [PAGE_OFS_W-1:0] s2_page_ofs = s2_base[PAGE_OFS_W-1:0] + s2_prod_lo[PAGE_OFS_W-1:0];
    wire [LINE_SUM_W-1:0] s2_line_sum = {{(LINE_SUM_W - LINE_OFS_W) {1'b0}}, s2_page_ofs[LINE_OFS_W-1:0]} +
                                        s2_row_bytes + {{(LINE_SUM_W - LINE_OFS_W) {1'b0}}, {LINE_OFS_W{1'b1}}};
    wire [ROW_LINES_W-1:0] s2_nlines = s2_line_sum[LINE_SUM_W-1:LINE_OFS_W];
    wire [PAGE_LINES_W-1:0] s2_to_page = PAGE_LINES - {1'b0, s2_page_ofs[PAGE_OFS_W-1:LINE_OFS_W]};
    wire [ROW_LINES_W-1:0] s2_split = (s2_to_page < {1'b0, s2_nlines}) ? s2_to_page[ROW_LINES_W-1:0] : s2_nlines;
    wire [KIND_W-1:0] s2_kind = s2_meta[RM_KIND_LSB+:KIND_W];
    wire s2_read = (s2_kind == KIND_ROW) || (s2_kind == KIND_GRAD) || (s2_kind == KIND_UPD);

    reg [RM_W-1:0] s2_meta_out;
    always @(*) begin
        s2_meta_out = s2_meta;
        if (s2_read) begin
            s2_meta_out[RM_SKIP_LSB+:4] = s2_addr[LINE_OFS_W-1:2];
            s2_meta_out[RM_NLINES_LSB+:ROW_LINES_W] = s2_nlines;
            s2_meta_out[RM_DETAIL_LSB+:DETAIL_W] = {{(DETAIL_W - ADDR_W) {1'b0}}, s2_addr};
        end
    end

    wire [ROWQ_W-1:0] push_data = {s2_meta_out, s2_read ? s2_split : {{(ROW_LINES_W - 1) {1'b0}}, 1'b1}};

    // Row buffers. Entry 0 is the oldest. The late pop shifts every entry
    // down and the push goes to the first entry left free.
    genvar k;
    generate
        for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_rowq
            wire [ROWQ_DEPTH*ROWQ_W-1:0] entries;
            reg  [ROWQ_CNT_W-1:0]        used;
            reg                          pop_late;
            reg                          stop_seen;
            reg                          cut;
            wire                         push = s2_valid && (s2_queue == g);
            wire [ROWQ_CNT_W-1:0]        shown = used - {{(ROWQ_CNT_W - 1) {1'b0}}, pop_late};
            wire                         head_valid = (shown != {ROWQ_CNT_W{1'b0}});
            wire [ROWQ_W-1:0]            head = pop_late ? entries[ROWQ_W+:ROWQ_W] : entries[0+:ROWQ_W];
            wire [RM_W-1:0]              head_meta = head[ROWQ_W-1-:RM_W];
            wire [KIND_W-1:0]            head_kind = head_meta[RM_KIND_LSB+:KIND_W];
            wire                         head_read = (head_kind == KIND_ROW) || (head_kind == KIND_GRAD) ||
                                                     (head_kind == KIND_UPD);
            wire                         head_end = (head_kind == KIND_END);

            // The head is hidden for one cycle when the stop rises or drops,
            // because emp_sched registers its candidate from the head a cycle
            // ahead and takes the payload at the grant. A pop in that cycle
            // still takes the head as it was shown in the cycle before.
            wire                         gap = abort[g] ^ stop_seen;
            wire                         convert = stop_seen && head_read;
            wire                         drop = cut && head_valid && !head_end;
            wire                         take = sched_row_pop[g] && head_valid;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    used      <= {ROWQ_CNT_W{1'b0}};
                    pop_late  <= 1'b0;
                    stop_seen <= 1'b0;
                    cut       <= 1'b0;
                end else begin
                    used      <= shown + {{(ROWQ_CNT_W - 1) {1'b0}}, push};
                    pop_late  <= take || drop;
                    stop_seen <= abort[g];
                    if (take && convert) begin
                        cut <= 1'b1;
                    end else if (take && head_end) begin
                        cut <= 1'b0;
                    end
                end
            end

            for (k = 0; k < ROWQ_DEPTH; k = k + 1) begin : g_entry
                localparam [ROWQ_CNT_W-1:0] ENTRY_ID = k;

                reg  [ROWQ_W-1:0] data;
                wire [ROWQ_W-1:0] behind;

                if (k < ROWQ_DEPTH - 1) begin : g_behind
                    assign behind = entries[(k+1)*ROWQ_W+:ROWQ_W];
                end else begin : g_last
                    assign behind = data;
                end

                // Storage is not reset
                always @(posedge clk) begin
                    if (push && (shown == ENTRY_ID)) begin
                        data <= push_data;
                    end else if (pop_late) begin
                        data <= behind;
                    end
                end

                assign entries[k*ROWQ_W+:ROWQ_W] = data;
            end

            // A read cut by the stop, shown as a FAULT at its own position. An
            // update item keeps its index entry.
            reg [RM_W-1:0] fault_meta;
            always @(*) begin
                fault_meta = {RM_W{1'b0}};
                fault_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
                fault_meta[RM_JSLOT_LSB+:JSLOT_W] = head_meta[RM_JSLOT_LSB+:JSLOT_W];
                fault_meta[RM_DOMAIN_LSB+:DOMAIN_W] = head_meta[RM_DOMAIN_LSB+:DOMAIN_W];
                fault_meta[RM_BAG_LSB+:BAG_W] = head_meta[RM_BAG_LSB+:BAG_W];
                fault_meta[RM_WEIGHT_LSB+:FP_W] = FP32_ONE;
                fault_meta[RM_DIM_LSB+:DIM_W] = head_meta[RM_DIM_LSB+:DIM_W];
                fault_meta[RM_FMT_LSB+:FMT_W] = head_meta[RM_FMT_LSB+:FMT_W];
                fault_meta[RM_MODE_LSB+:MODE_W] = head_meta[RM_MODE_LSB+:MODE_W];
                fault_meta[RM_NLINES_LSB+:ROW_LINES_W] = ONE_LINE;
                fault_meta[RM_CODE_LSB+:CODE_W] = CODE_ABORTED;
                fault_meta[RM_SLOT_LSB+:SLOT_W] = head_meta[RM_SLOT_LSB+:SLOT_W];
                fault_meta[RM_UPD_BIT] = head_meta[RM_UPD_BIT];
                fault_meta[RM_STATE_BIT] = head_meta[RM_STATE_BIT];
                if (head_meta[RM_UPD_BIT]) begin
                    fault_meta[RM_ENTRY_LSB+:IDX_ENTRY_W] = head_meta[RM_ENTRY_LSB+:IDX_ENTRY_W];
                end
            end

            assign count_all[g*ROWQ_CNT_W+:ROWQ_CNT_W] = shown;
            assign idx_row_valid[g] = head_valid && !gap && !drop;

            // A ROW, GRAD or UPD carries its address in the detail field
            assign idx_row_meta[g*RM_W+:RM_W] = convert ? fault_meta : head_meta;
            assign idx_row_addr[g*ADDR_W+:ADDR_W] = (head_read && !convert) ? head_meta[RM_DETAIL_LSB+:ADDR_W] :
                                                                              {ADDR_W{1'b0}};
            assign idx_row_split[g*ROW_LINES_W+:ROW_LINES_W] = convert ? ONE_LINE : head[ROW_LINES_W-1:0];
        end
    endgenerate

endmodule
