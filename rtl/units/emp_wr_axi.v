// AXI write side of the writer. Closed data bursts, update row bursts and
// completion records are issued one per cycle into the AW queue, the W order
// queue and a per-queue table of outstanding bursts, which B responses walk in
// order because every write of a queue shares its AWID. W beats follow the W
// order queue, so W may run ahead of AW but never out of AW order.
module emp_wr_axi #(
    parameter TABLE_DEPTH = 20,
    parameter TABLE_PTR_W = 5
) (
    clk,
    rst_n,
    burst_push,
    burst_space,
    burst_jslot,
    burst_line,
    burst_len,
    burst_bag,
    row_push,
    row_space,
    row_jslot,
    row_line,
    row_len,
    row_ent,
    row_end,
    cpl_valid,
    cpl_ready,
    cpl_jslot,
    cpl_addr,
    cpl_data,
    wbeat_valid,
    wbeat_ready,
    wbeat_data,
    wbeat_mask,
    rbeat_valid,
    rbeat_ready,
    rbeat_data,
    rbeat_mask,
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
    axi_bresp,
    axi_bvalid,
    axi_bready,
    rsp_valid,
    rsp_jslot,
    rsp_cpl,
    rsp_bag,
    rsp_err,
    rsp_addr,
    rsp_row,
    rsp_row_end,
    rsp_ent
);

    `include "emp_defs.vh"

    localparam QUARTERS = LINE_BYTES / OUT_ALIGN_BYTES;
    localparam QUARTER_BITS = 8 * OUT_ALIGN_BYTES;
    localparam QUARTER_W = 2;
    localparam OUT_ALIGN_W = 4;
    localparam QADDR_W = ADDR_W - OUT_ALIGN_W;
    localparam BURST_LEN_W = 4;
    localparam ROW_LEN_W = 6;
    localparam WORDS = LINE_BYTES / 4;
    localparam WORD_BYTES = 4;
    localparam WORDS_PER_QUARTER = OUT_ALIGN_BYTES / WORD_BYTES;
    localparam TABLE_CNT_W = TABLE_PTR_W + 1;
    localparam [TABLE_PTR_W-1:0] TABLE_LAST = TABLE_DEPTH - 1;
    localparam TABLE_WORDS = NUM_QUEUES * TABLE_DEPTH;
    localparam TABLE_ADDR_W = $clog2(TABLE_WORDS);
    localparam [TABLE_ADDR_W-1:0] TABLE_STRIDE = TABLE_DEPTH;
    localparam TABLE_W = JSEQ_W + 4 + ENT_W + QADDR_W;
    localparam DATAQ_W = JSLOT_W + 1 + LINE_ADDR_W + BURST_LEN_W;
    localparam DATAQ_DEPTH = 4;
    localparam DATAQ_CNT_W = 3;
    localparam ROWQ_W = JSLOT_W + LINE_ADDR_W + ROW_LEN_W + ENT_W + 1;
    localparam ROWQ_DEPTH = 4;
    localparam ROWQ_CNT_W = 3;
    localparam AWQ_W = QUEUE_W + LINE_ADDR_W + ROW_LEN_W;
    localparam AWQ_DEPTH = 4;
    localparam AWQ_CNT_W = 3;
    localparam ORDERQ_W = 2 + ROW_LEN_W;
    localparam ORDERQ_DEPTH = 8;
    localparam ORDERQ_CNT_W = 4;
    localparam CPLQ_W = QUARTER_W + QUARTER_BITS;
    localparam CPLQ_DEPTH = 4;
    localparam CPLQ_CNT_W = 3;

    input wire clk;
    input wire rst_n;

    // Closed data bursts
    input wire burst_push;
    output wire burst_space;
    input wire [JSLOT_W-1:0] burst_jslot;
    input wire [LINE_ADDR_W-1:0] burst_line;
    input wire [BURST_LEN_W-1:0] burst_len;
    input wire burst_bag;

    // Closed update row bursts
    input wire row_push;
    output wire row_space;
    input wire [JSLOT_W-1:0] row_jslot;
    input wire [LINE_ADDR_W-1:0] row_line;
    input wire [ROW_LEN_W-1:0] row_len;
    input wire [ENT_W-1:0] row_ent;
    input wire row_end;

    // Completion records
    input wire cpl_valid;
    output wire cpl_ready;
    input wire [JSLOT_W-1:0] cpl_jslot;
    input wire [ADDR_W-1:0] cpl_addr;
    input wire [QUARTER_BITS-1:0] cpl_data;

    // Data beats in burst order
    input wire wbeat_valid;
    output wire wbeat_ready;
    input wire [LINE_BITS-1:0] wbeat_data;
    input wire [QUARTERS-1:0] wbeat_mask;

    // Update row beats in burst order, a strobe bit per word
    input wire rbeat_valid;
    output wire rbeat_ready;
    input wire [LINE_BITS-1:0] rbeat_data;
    input wire [WORDS-1:0] rbeat_mask;

    // AXI4 write channels
    output wire [AXI_ID_W-1:0] axi_awid;
    output wire [ADDR_W-1:0] axi_awaddr;
    output wire [AXI_LEN_W-1:0] axi_awlen;
    output wire [2:0] axi_awsize;
    output wire [1:0] axi_awburst;
    output wire axi_awlock;
    output wire [3:0] axi_awcache;
    output wire [2:0] axi_awprot;
    output wire axi_awvalid;
    input wire axi_awready;
    output wire [AXI_DATA_W-1:0] axi_wdata;
    output wire [AXI_STRB_W-1:0] axi_wstrb;
    output wire axi_wlast;
    output wire axi_wvalid;
    input wire axi_wready;
    input wire [AXI_ID_W-1:0] axi_bid;
    input wire [1:0] axi_bresp;
    input wire axi_bvalid;
    output reg axi_bready;

    // Write responses, one cycle after B
    output reg rsp_valid;
    output wire [JSLOT_W-1:0] rsp_jslot;
    output wire rsp_cpl;
    output wire rsp_bag;
    output reg rsp_err;
    output wire [ADDR_W-1:0] rsp_addr;
    output wire rsp_row;
    output wire rsp_row_end;
    output wire [ENT_W-1:0] rsp_ent;

    // Records sit on 16-byte boundaries and every write ID has 2'b00 on top
    wire unused_inputs = &{1'b0, cpl_addr[OUT_ALIGN_W-1:0], axi_bid[AXI_ID_W-1:QUEUE_W]};

    // Data burst queue
    wire                            dataq_valid;
    wire                            dataq_ready;
    wire [DATAQ_W-1:0]              dataq_out;
    wire [DATAQ_CNT_W-1:0]          dataq_used;
    wire                            unused_dataq_in_ready;

    assign burst_space = (dataq_used != DATAQ_DEPTH[DATAQ_CNT_W-1:0]);

    emp_fifo #(
        .WIDTH(DATAQ_W),
        .DEPTH(DATAQ_DEPTH),
        .CNT_W(DATAQ_CNT_W)
    ) u_dataq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (burst_push),
        .in_ready (unused_dataq_in_ready),
        .in_data  ({burst_jslot, burst_bag, burst_line, burst_len}),
        .out_valid(dataq_valid),
        .out_ready(dataq_ready),
        .out_data (dataq_out),
        .count    (dataq_used)
    );

    wire [JSLOT_W-1:0]     data_jslot = dataq_out[DATAQ_W-1-:JSLOT_W];
    wire                   data_bag   = dataq_out[BURST_LEN_W+LINE_ADDR_W];
    wire [LINE_ADDR_W-1:0] data_line  = dataq_out[BURST_LEN_W+:LINE_ADDR_W];
    wire [BURST_LEN_W-1:0] data_len   = dataq_out[BURST_LEN_W-1:0];
    wire [QUEUE_W-1:0]     data_queue = data_jslot[JSLOT_W-1-:QUEUE_W];
    wire [QUEUE_W-1:0]     cpl_queue  = cpl_jslot[JSLOT_W-1-:QUEUE_W];

    // Update row burst queue
    wire                   rowq_valid;
    wire                   rowq_ready;
    wire [ROWQ_W-1:0]      rowq_out;
    wire [ROWQ_CNT_W-1:0]  rowq_used;
    wire                   unused_rowq_in_ready;

    assign row_space = (rowq_used != ROWQ_DEPTH[ROWQ_CNT_W-1:0]);

    emp_fifo #(
        .WIDTH(ROWQ_W),
        .DEPTH(ROWQ_DEPTH),
        .CNT_W(ROWQ_CNT_W)
    ) u_rowq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (row_push),
        .in_ready (unused_rowq_in_ready),
        .in_data  ({row_jslot, row_end, row_ent, row_line, row_len}),
        .out_valid(rowq_valid),
        .out_ready(rowq_ready),
        .out_data (rowq_out),
        .count    (rowq_used)
    );

    wire [JSLOT_W-1:0]     urow_jslot = rowq_out[ROWQ_W-1-:JSLOT_W];
    wire                   urow_end   = rowq_out[ROW_LEN_W+LINE_ADDR_W+ENT_W];
    wire [ENT_W-1:0]       urow_ent   = rowq_out[ROW_LEN_W+LINE_ADDR_W+:ENT_W];
    wire [LINE_ADDR_W-1:0] urow_line  = rowq_out[ROW_LEN_W+:LINE_ADDR_W];
    wire [ROW_LEN_W-1:0]   urow_len   = rowq_out[ROW_LEN_W-1:0];
    wire [QUEUE_W-1:0]     urow_queue = urow_jslot[JSLOT_W-1-:QUEUE_W];

    // Outstanding burst table per queue. The output room keeps the bag
    // bursts of a queue to 16, a job has one flush or record open at most, and
    // the update row room keeps the row bursts to the rest of the table, so no
    // check below ever waits while emp_rob honours wr_d_room and wr_q_uroom.
    // Each queue owns TABLE_DEPTH consecutive words of the RAM.
    reg  [TABLE_PTR_W-1:0] table_wptr [0:NUM_QUEUES-1];
    reg  [TABLE_PTR_W-1:0] table_rptr [0:NUM_QUEUES-1];
    reg  [TABLE_CNT_W-1:0] table_used [0:NUM_QUEUES-1];
    wire [NUM_QUEUES-1:0]  table_full;

    wire [AWQ_CNT_W-1:0]    awq_used;
    wire [ORDERQ_CNT_W-1:0] orderq_used;
    wire [CPLQ_CNT_W-1:0]   cplq_used;

    // Issue, completion records first. Bag and row bursts take turns when
    // both wait.
    reg  rows_first;

    wire issue_room = (awq_used != AWQ_DEPTH[AWQ_CNT_W-1:0]) &&
                      (orderq_used != ORDERQ_DEPTH[ORDERQ_CNT_W-1:0]);
    wire take_cpl   = cpl_valid && issue_room &&
                      (cplq_used != CPLQ_DEPTH[CPLQ_CNT_W-1:0]) &&
                      !table_full[cpl_queue];
    wire data_ok    = dataq_valid && !table_full[data_queue];
    wire row_ok     = rowq_valid && !table_full[urow_queue];
    wire take_data  = !take_cpl && issue_room && data_ok && !(rows_first && row_ok);
    wire take_row   = !take_cpl && issue_room && row_ok && !take_data;
    wire issue      = take_cpl || take_data || take_row;

    assign cpl_ready   = take_cpl;
    assign dataq_ready = take_data;
    assign rowq_ready  = take_row;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rows_first <= 1'b0;
        end else if (take_data) begin
            rows_first <= 1'b1;
        end else if (take_row) begin
            rows_first <= 1'b0;
        end
    end

    wire [QUEUE_W-1:0]     issue_queue = take_cpl ? cpl_queue : take_row ? urow_queue : data_queue;
    wire [JSEQ_W-1:0]      issue_seq   = take_cpl ? cpl_jslot[JSEQ_W-1:0] :
                                         take_row ? urow_jslot[JSEQ_W-1:0] : data_jslot[JSEQ_W-1:0];
    wire [LINE_ADDR_W-1:0] issue_line  = take_cpl ? cpl_addr[ADDR_W-1:LINE_OFS_W] :
                                         take_row ? urow_line : data_line;
    wire [ROW_LEN_W-1:0]   issue_len   = take_cpl ? {ROW_LEN_W{1'b0}} :
                                         take_row ? urow_len : {{(ROW_LEN_W - BURST_LEN_W) {1'b0}}, data_len};
    wire [QADDR_W-1:0]     issue_qaddr = take_cpl ? cpl_addr[ADDR_W-1:OUT_ALIGN_W] :
                                         {issue_line, {QUARTER_W{1'b0}}};

    // AW queue
    wire               awq_valid;
    wire [AWQ_W-1:0]   awq_out;
    wire               unused_awq_in_ready;

    emp_fifo #(
        .WIDTH(AWQ_W),
        .DEPTH(AWQ_DEPTH),
        .CNT_W(AWQ_CNT_W)
    ) u_awq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (issue),
        .in_ready (unused_awq_in_ready),
        .in_data  ({issue_queue, issue_line, issue_len}),
        .out_valid(awq_valid),
        .out_ready(axi_awready),
        .out_data (awq_out),
        .count    (awq_used)
    );

    assign axi_awvalid = awq_valid;
    // AW and W payloads are forced to zero while their valid is low, because
    // the queues behind them hold no reset and the ports must be known after reset
    wire [AWQ_W-1:0] aw_payload = awq_valid ? awq_out : {AWQ_W{1'b0}};

    assign axi_awid    = {{(AXI_ID_W - QUEUE_W) {1'b0}}, aw_payload[AWQ_W-1-:QUEUE_W]};
    assign axi_awaddr  = {aw_payload[ROW_LEN_W+:LINE_ADDR_W], {LINE_OFS_W{1'b0}}};
    assign axi_awlen   = {{(AXI_LEN_W - ROW_LEN_W) {1'b0}}, aw_payload[ROW_LEN_W-1:0]};
    assign axi_awsize  = AXI_SIZE_64B;
    assign axi_awburst = AXI_BURST_INCR;
    assign axi_awlock  = 1'b0;
    assign axi_awcache = AXI_CACHE_DEFAULT;
    assign axi_awprot  = AXI_PROT_DEFAULT;

    // W order and completion record beats
    wire                orderq_valid;
    wire                orderq_ready;
    wire [ORDERQ_W-1:0] orderq_out;
    wire                unused_orderq_in_ready;

    emp_fifo #(
        .WIDTH(ORDERQ_W),
        .DEPTH(ORDERQ_DEPTH),
        .CNT_W(ORDERQ_CNT_W)
    ) u_orderq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (issue),
        .in_ready (unused_orderq_in_ready),
        .in_data  ({take_cpl, take_row, issue_len}),
        .out_valid(orderq_valid),
        .out_ready(orderq_ready),
        .out_data (orderq_out),
        .count    (orderq_used)
    );

    wire              cplq_valid;
    wire              cplq_ready;
    wire [CPLQ_W-1:0] cplq_out;
    wire              unused_cplq_in_ready;

    emp_fifo #(
        .WIDTH(CPLQ_W),
        .DEPTH(CPLQ_DEPTH),
        .CNT_W(CPLQ_CNT_W)
    ) u_cplq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (take_cpl),
        .in_ready (unused_cplq_in_ready),
        .in_data  ({cpl_addr[LINE_OFS_W-1:OUT_ALIGN_W], cpl_data}),
        .out_valid(cplq_valid),
        .out_ready(cplq_ready),
        .out_data (cplq_out),
        .count    (cplq_used)
    );

    // W channel
    reg  [ROW_LEN_W-1:0]   wbeat_count;

    wire                   order_cpl   = orderq_out[ORDERQ_W-1];
    wire                   order_row   = orderq_out[ORDERQ_W-2];
    wire [ROW_LEN_W-1:0]   order_len   = orderq_out[ROW_LEN_W-1:0];
    wire [QUARTER_W-1:0]   cpl_quarter = cplq_out[CPLQ_W-1-:QUARTER_W];
    wire [QUARTERS-1:0]    w_quarters  = order_cpl ? ({{(QUARTERS - 1) {1'b0}}, 1'b1} << cpl_quarter) :
                                                     wbeat_mask;
    wire [WORDS-1:0]       w_words;

    genvar strobe_word;
    generate
        for (strobe_word = 0; strobe_word < WORDS; strobe_word = strobe_word + 1) begin : g_word
            assign w_words[strobe_word] = order_row ? rbeat_mask[strobe_word] :
                                                      w_quarters[strobe_word/WORDS_PER_QUARTER];
        end
    endgenerate

    assign axi_wvalid = orderq_valid && (order_cpl ? cplq_valid : order_row ? rbeat_valid : wbeat_valid);
    assign axi_wdata  = !axi_wvalid ? {(QUARTERS * QUARTER_BITS) {1'b0}} :
                        order_cpl   ? {QUARTERS{cplq_out[QUARTER_BITS-1:0]}} :
                        order_row   ? rbeat_data : wbeat_data;
    assign axi_wlast  = axi_wvalid && (order_cpl || (wbeat_count == order_len));

    genvar strobe_byte;
    generate
        for (strobe_byte = 0; strobe_byte < WORDS; strobe_byte = strobe_byte + 1) begin : g_strobe
            assign axi_wstrb[strobe_byte*WORD_BYTES+:WORD_BYTES] = {WORD_BYTES{axi_wvalid && w_words[strobe_byte]}};
        end
    endgenerate

    wire w_fire = axi_wvalid && axi_wready;

    assign wbeat_ready  = w_fire && !order_cpl && !order_row;
    assign rbeat_ready  = w_fire && order_row;
    assign cplq_ready   = w_fire && order_cpl;
    assign orderq_ready = w_fire && axi_wlast;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wbeat_count <= {ROW_LEN_W{1'b0}};
        end else if (w_fire) begin
            wbeat_count <= axi_wlast ? {ROW_LEN_W{1'b0}} : wbeat_count + 1'b1;
        end
    end

    // B channel
    wire                    b_fire  = axi_bvalid && axi_bready;
    wire [QUEUE_W-1:0]      b_queue = axi_bid[QUEUE_W-1:0];
    wire [TABLE_W-1:0]      table_rdata;
    reg  [QUEUE_W-1:0]      rsp_queue;

    wire [TABLE_ADDR_W-1:0] table_raddr = {{(TABLE_ADDR_W - QUEUE_W) {1'b0}}, b_queue} * TABLE_STRIDE +
                                          {{(TABLE_ADDR_W - TABLE_PTR_W) {1'b0}}, table_rptr[b_queue]};
    wire [TABLE_ADDR_W-1:0] table_waddr = {{(TABLE_ADDR_W - QUEUE_W) {1'b0}}, issue_queue} * TABLE_STRIDE +
                                          {{(TABLE_ADDR_W - TABLE_PTR_W) {1'b0}}, table_wptr[issue_queue]};

    emp_ram_1r1w #(
        .WIDTH (TABLE_W),
        .DEPTH (TABLE_WORDS),
        .ADDR_W(TABLE_ADDR_W)
    ) u_table (
        .clk  (clk),
        .re   (b_fire),
        .raddr(table_raddr),
        .rdata(table_rdata),
        .we   (issue),
        .waddr(table_waddr),
        .wdata({issue_seq, take_cpl, take_data && data_bag, take_row, take_row && urow_end, urow_ent, issue_qaddr})
    );

    assign rsp_jslot   = {rsp_queue, table_rdata[TABLE_W-1-:JSEQ_W]};
    assign rsp_cpl     = table_rdata[QADDR_W+ENT_W+3];
    assign rsp_bag     = table_rdata[QADDR_W+ENT_W+2];
    assign rsp_row     = rsp_valid && table_rdata[QADDR_W+ENT_W+1];
    assign rsp_row_end = table_rdata[QADDR_W+ENT_W];
    assign rsp_ent     = table_rdata[QADDR_W+:ENT_W];
    assign rsp_addr    = {table_rdata[QADDR_W-1:0], {OUT_ALIGN_W{1'b0}}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            axi_bready <= 1'b0;
            rsp_valid  <= 1'b0;
            rsp_err    <= 1'b0;
            rsp_queue  <= {QUEUE_W{1'b0}};
        end else begin
            axi_bready <= 1'b1;
            rsp_valid  <= b_fire;
            if (b_fire) begin
                rsp_queue <= b_queue;
                rsp_err   <= (axi_bresp == AXI_RESP_SLVERR) || (axi_bresp == AXI_RESP_DECERR);
            end
        end
    end

    // Table pointers and fill per queue
    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            wire [QUEUE_W-1:0] queue_id = q;
            wire               added    = issue && (issue_queue == queue_id);
            wire               answered = b_fire && (b_queue == queue_id);
            wire               wrap_w   = (table_wptr[q] == TABLE_LAST);
            wire               wrap_r   = (table_rptr[q] == TABLE_LAST);

            assign table_full[q] = (table_used[q] == TABLE_DEPTH[TABLE_CNT_W-1:0]);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    table_wptr[q] <= {TABLE_PTR_W{1'b0}};
                    table_rptr[q] <= {TABLE_PTR_W{1'b0}};
                    table_used[q] <= {TABLE_CNT_W{1'b0}};
                end else begin
                    if (added) begin
                        table_wptr[q] <= wrap_w ? {TABLE_PTR_W{1'b0}} : table_wptr[q] + 1'b1;
                    end
                    if (answered) begin
                        table_rptr[q] <= wrap_r ? {TABLE_PTR_W{1'b0}} : table_rptr[q] + 1'b1;
                    end
                    if (added && !answered) begin
                        table_used[q] <= table_used[q] + 1'b1;
                    end else if (answered && !added) begin
                        table_used[q] <= table_used[q] - 1'b1;
                    end
                end
            end
        end
    endgenerate

endmodule
