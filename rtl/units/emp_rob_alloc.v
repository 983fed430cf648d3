// Line allocation of the reorder buffer. A granted item takes its lines from
// the free list one per cycle. A ROW, GRAD or UPD then queues one or two
// bursts, or, when it is a cacheable ROW, sends one cache lookup per line as
// the line is taken. Row bursts and the cache's one-beat reads share
// rob_burst_* round robin.
module emp_rob_alloc (
    clk,
    rst_n,
    running,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_addr,
    sched_row_split,
    free_empty,
    free_line,
    alloc_step,
    alloc_at_first,
    alloc_prev_line,
    alloc_row_line,
    alloc_done,
    alloc_domain,
    alloc_is_row,
    alloc_lines,
    meta_wdata,
    rob_lookup_valid,
    cache_lookup_ready,
    rob_lookup_domain,
    rob_lookup_jslot,
    rob_lookup_slot,
    rob_lookup_laddr,
    rob_lookup_line,
    rob_lookup_row,
    cache_rd_valid,
    rob_cache_rd_ready,
    cache_rd_domain,
    cache_rd_laddr,
    cache_rd_line,
    cache_rd_row,
    cache_rd_fill,
    cache_rd_mshr,
    rob_burst_valid,
    rdq_burst_ready,
    rob_burst_domain,
    rob_burst_addr,
    rob_burst_beats,
    issue_valid,
    issue_line,
    issue_row,
    issue_fill,
    issue_mshr
);

    `include "emp_defs.vh"

    localparam SB_CNT_W = 2;
    localparam SB_OFS_W = DIM_W + 2;
    localparam META_RAM_W = RM_W + SB_CNT_W + 2 * LINE_ID_W;
    localparam SB_ONE_LINE_MAX = LINE_BYTES - 2 * FP_W / 8;

    localparam BURSTQ_DEPTH = 4;
    localparam BURSTQ_CNT_W = 3;
    localparam BURSTQ_W = DOMAIN_W + LINE_ADDR_W + BURST_BEATS_W + 2 * LINE_ID_W;
    localparam READQ_DEPTH = 2;
    localparam READQ_CNT_W = 2;
    localparam READQ_W = DOMAIN_W + LINE_ADDR_W + 2 * LINE_ID_W + 1 + MSHR_W;

    input wire clk;
    input wire rst_n;
    input wire running;
    input wire sched_row_valid;
    output wire rob_row_ready;
    input wire [RM_W-1:0] sched_row_meta;
    input wire [ADDR_W-1:0] sched_row_addr;
    input wire [ROW_LINES_W-1:0] sched_row_split;
    input wire free_empty;
    input wire [LINE_ID_W-1:0] free_line;
    output wire alloc_step;
    output wire alloc_at_first;
    output reg [LINE_ID_W-1:0] alloc_prev_line;
    output wire [LINE_ID_W-1:0] alloc_row_line;
    output wire alloc_done;
    output wire [DOMAIN_W-1:0] alloc_domain;
    output reg alloc_is_row;
    output reg [ROW_LINES_W-1:0] alloc_lines;
    output wire [META_RAM_W-1:0] meta_wdata;
    output wire rob_lookup_valid;
    input wire cache_lookup_ready;
    output wire [DOMAIN_W-1:0] rob_lookup_domain;
    output wire [JSLOT_W-1:0] rob_lookup_jslot;
    output wire [SLOT_W-1:0] rob_lookup_slot;
    output wire [LINE_ADDR_W-1:0] rob_lookup_laddr;
    output wire [LINE_ID_W-1:0] rob_lookup_line;
    output wire [LINE_ID_W-1:0] rob_lookup_row;
    input wire cache_rd_valid;
    output wire rob_cache_rd_ready;
    input wire [DOMAIN_W-1:0] cache_rd_domain;
    input wire [LINE_ADDR_W-1:0] cache_rd_laddr;
    input wire [LINE_ID_W-1:0] cache_rd_line;
    input wire [LINE_ID_W-1:0] cache_rd_row;
    input wire cache_rd_fill;
    input wire [MSHR_W-1:0] cache_rd_mshr;
    output reg rob_burst_valid;
    input wire rdq_burst_ready;
    output reg [DOMAIN_W-1:0] rob_burst_domain;
    output wire [ADDR_W-1:0] rob_burst_addr;
    output reg [BURST_BEATS_W-1:0] rob_burst_beats;
    output wire issue_valid;
    output reg [LINE_ID_W-1:0] issue_line;
    output reg [LINE_ID_W-1:0] issue_row;
    output reg issue_fill;
    output reg [MSHR_W-1:0] issue_mshr;

    // Allocation state

    reg                      alloc_busy;
    reg  [RM_W-1:0]          alloc_meta;
    reg  [LINE_ADDR_W-1:0]   alloc_laddr0;
    reg  [LINE_ADDR_W-1:0]   alloc_laddr1;
    reg  [LINE_ADDR_W-1:0]   alloc_laddr;
    reg  [ROW_LINES_W-1:0]   alloc_split;
    reg  [ROW_LINES_W-1:0]   alloc_sb_index;
    reg  [SB_CNT_W-1:0]      alloc_sb_cnt;
    reg                      alloc_cache;
    reg  [ROW_LINES_W-1:0]   alloc_count;
    reg  [LINE_ID_W-1:0]     alloc_first_line;
    reg  [LINE_ID_W-1:0]     alloc_split_line;
    reg  [LINE_ID_W-1:0]     alloc_sb_line;

    wire [BURSTQ_CNT_W-1:0]  burstq_count;
    wire                     burstq_room = (burstq_count != BURSTQ_DEPTH[BURSTQ_CNT_W-1:0]);

    // A cacheable row waits on the lookup port, everything else on burst queue room
    wire                     alloc_ready = alloc_cache ? cache_lookup_ready : burstq_room;
    wire [ROW_LINES_W-1:0]   alloc_count_next = alloc_count + 1'b1;

    assign alloc_at_first = (alloc_count == {ROW_LINES_W{1'b0}});
    assign alloc_step     = alloc_busy && !free_empty && alloc_ready;
    assign alloc_done     = alloc_step && (alloc_count_next == alloc_lines);
    assign alloc_row_line = alloc_at_first ? free_line : alloc_first_line;
    assign alloc_domain   = alloc_meta[RM_DOMAIN_LSB +: DOMAIN_W];
    assign rob_row_ready  = running && (!alloc_busy || alloc_done);

    wire                     accept = sched_row_valid && rob_row_ready;

    // Item decode
    wire [KIND_W-1:0]        in_kind = sched_row_meta[RM_KIND_LSB +: KIND_W];
    wire                     in_is_row = (in_kind == KIND_ROW) || (in_kind == KIND_GRAD) || (in_kind == KIND_UPD);
    wire [ROW_LINES_W-1:0]   in_nlines = sched_row_meta[RM_NLINES_LSB +: ROW_LINES_W];
    wire [DIM_W-1:0]         in_dim = sched_row_meta[RM_DIM_LSB +: DIM_W];
    wire [3:0]               in_skip = sched_row_meta[RM_SKIP_LSB +: 4];
    wire [FMT_W-1:0]         in_fmt = sched_row_meta[RM_FMT_LSB +: FMT_W];
    wire                     in_int8 = (in_kind == KIND_ROW) && (in_fmt == FMT_INT8);
    wire                     in_state = (in_kind == KIND_UPD) && sched_row_meta[RM_STATE_BIT];
    wire [LINE_ADDR_W-1:0]   in_laddr0 = sched_row_addr[ADDR_W-1:LINE_OFS_W];

    // Scale and bias, or the state word, sit right after the row's data bytes.
    // The state word is 4-byte aligned, so it never needs a second line.
    wire [SB_OFS_W-1:0]      in_data_bytes = (in_fmt == FMT_INT8) ? {2'b00, in_dim} :
                                             (in_fmt == FMT_FP32) ? {in_dim, 2'b00} : {1'b0, in_dim, 1'b0};
    wire [SB_OFS_W-1:0]      in_sb_ofs = {{(SB_OFS_W-6){1'b0}}, in_skip, 2'b00} + in_data_bytes;
    wire [ROW_LINES_W-1:0]   in_sb_index = in_sb_ofs[LINE_OFS_W +: ROW_LINES_W];
    wire                     in_sb_two = (in_sb_ofs[LINE_OFS_W-1:0] > SB_ONE_LINE_MAX[LINE_OFS_W-1:0]);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            alloc_busy     <= 1'b0;
            alloc_count    <= {ROW_LINES_W{1'b0}};
            alloc_lines    <= {ROW_LINES_W{1'b0}};
            alloc_split    <= {ROW_LINES_W{1'b0}};
            alloc_is_row   <= 1'b0;
            alloc_cache    <= 1'b0;
            alloc_sb_index <= {ROW_LINES_W{1'b0}};
            alloc_sb_cnt   <= {SB_CNT_W{1'b0}};
        end else begin
            if (accept) begin
                alloc_busy     <= 1'b1;
                alloc_lines    <= in_is_row ? in_nlines : {{(ROW_LINES_W-1){1'b0}}, 1'b1};
                alloc_split    <= sched_row_split;
                alloc_is_row   <= in_is_row;
                alloc_cache    <= (in_kind == KIND_ROW) && sched_row_meta[RM_CACHE_BIT];
                alloc_sb_index <= in_sb_index;
                alloc_sb_cnt   <= in_state ? 2'd1 : !in_int8 ? 2'd0 : (in_sb_two ? 2'd2 : 2'd1);
            end else if (alloc_done) begin
                alloc_busy <= 1'b0;
            end
            if (alloc_done) begin
                alloc_count <= {ROW_LINES_W{1'b0}};
            end else if (alloc_step) begin
                alloc_count <= alloc_count_next;
            end
        end
    end

    always @(posedge clk) begin
        if (accept) begin
            alloc_meta     <= sched_row_meta;
            alloc_laddr0   <= in_laddr0;
            alloc_laddr1   <= in_laddr0 + {{(LINE_ADDR_W-ROW_LINES_W){1'b0}}, sched_row_split};
            alloc_laddr    <= in_laddr0;
        end else if (alloc_step) begin
            alloc_laddr <= alloc_laddr + 1'b1;
        end
        if (alloc_step) begin
            alloc_prev_line <= free_line;
            if (alloc_at_first) begin
                alloc_first_line <= free_line;
            end
            if (alloc_count == alloc_split) begin
                alloc_split_line <= free_line;
            end
            if (alloc_count == alloc_sb_index) begin
                alloc_sb_line <= free_line;
            end
        end
    end

    // Row meta, written at the first line once the last line is taken
    wire [LINE_ID_W-1:0] sb_first_line = (alloc_count == alloc_sb_index) ? free_line : alloc_sb_line;

    assign meta_wdata = {free_line, sb_first_line, alloc_sb_cnt, alloc_meta};

    // Cache lookups, one per line as it is taken
    assign rob_lookup_valid  = alloc_busy && alloc_cache && !free_empty;
    assign rob_lookup_domain = alloc_domain;
    assign rob_lookup_jslot  = alloc_meta[RM_JSLOT_LSB +: JSLOT_W];
    assign rob_lookup_slot   = alloc_meta[RM_SLOT_LSB +: SLOT_W];
    assign rob_lookup_laddr  = alloc_laddr;
    assign rob_lookup_line   = free_line;
    assign rob_lookup_row    = alloc_row_line;

    // Bursts of an uncached item, queued once their lines are linked
    wire                     row_bursts = alloc_is_row && !alloc_cache;
    wire                     burst_first = alloc_step && row_bursts && (alloc_count_next == alloc_split);
    wire                     burst_second = alloc_done && row_bursts && (alloc_split != alloc_lines);
    wire [LINE_ID_W-1:0]     second_line = (alloc_count == alloc_split) ? free_line : alloc_split_line;
    wire [BURSTQ_W-1:0]      burstq_in = burst_second ?
        {alloc_domain, alloc_laddr1, alloc_lines - alloc_split, second_line, alloc_row_line} :
        {alloc_domain, alloc_laddr0, alloc_split, alloc_row_line, alloc_row_line};

    wire                     burstq_valid;
    wire                     burstq_pop;
    wire [BURSTQ_W-1:0]      burstq_out;
    wire                     burstq_in_ready;

    emp_fifo #(
        .WIDTH(BURSTQ_W),
        .DEPTH(BURSTQ_DEPTH),
        .CNT_W(BURSTQ_CNT_W)
    ) u_burstq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (burst_first || burst_second),
        .in_ready (burstq_in_ready),
        .in_data  (burstq_in),
        .out_valid(burstq_valid),
        .out_ready(burstq_pop),
        .out_data (burstq_out),
        .count    (burstq_count)
    );

    // Cache reads
    wire [READQ_CNT_W-1:0]   readq_count;
    wire                     readq_valid;
    wire                     readq_pop;
    wire [READQ_W-1:0]       readq_out;
    wire                     readq_in_ready;

    assign rob_cache_rd_ready = running && (readq_count != READQ_DEPTH[READQ_CNT_W-1:0]);

    emp_fifo #(
        .WIDTH(READQ_W),
        .DEPTH(READQ_DEPTH),
        .CNT_W(READQ_CNT_W)
    ) u_readq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cache_rd_valid && rob_cache_rd_ready),
        .in_ready (readq_in_ready),
        .in_data  ({cache_rd_domain, cache_rd_laddr, cache_rd_line, cache_rd_row, cache_rd_fill, cache_rd_mshr}),
        .out_valid(readq_valid),
        .out_ready(readq_pop),
        .out_data (readq_out),
        .count    (readq_count)
    );

    wire [DOMAIN_W-1:0]      row_domain;
    wire [LINE_ADDR_W-1:0]   row_laddr;
    wire [BURST_BEATS_W-1:0] row_beats;
    wire [LINE_ID_W-1:0]     row_line;
    wire [LINE_ID_W-1:0]     row_row;
    wire [DOMAIN_W-1:0]      read_domain;
    wire [LINE_ADDR_W-1:0]   read_laddr;
    wire [LINE_ID_W-1:0]     read_line;
    wire [LINE_ID_W-1:0]     read_row;
    wire                     read_fill;
    wire [MSHR_W-1:0]        read_mshr;

    assign {row_domain, row_laddr, row_beats, row_line, row_row} = burstq_out;
    assign {read_domain, read_laddr, read_line, read_row, read_fill, read_mshr} = readq_out;

    // Burst output register
    // The choice is registered so the burst holds while rdq waits, whatever
    // arrives in the queues meanwhile. The two queues alternate when both wait.
    reg                      last_read;
    reg  [LINE_ADDR_W-1:0]   burst_laddr;

    assign issue_valid    = rob_burst_valid && rdq_burst_ready;
    assign rob_burst_addr = {burst_laddr, {LINE_OFS_W{1'b0}}};

    wire                     out_load = !rob_burst_valid || rdq_burst_ready;
    wire                     take_read = readq_valid && (!burstq_valid || !last_read);

    assign readq_pop  = out_load && take_read;
    assign burstq_pop = out_load && burstq_valid && !take_read;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            rob_burst_valid <= 1'b0;
            last_read       <= 1'b0;
        end else if (out_load) begin
            rob_burst_valid <= readq_valid || burstq_valid;
            if (readq_valid || burstq_valid) begin
                last_read <= take_read;
            end
        end
    end

    always @(posedge clk) begin
        if (readq_pop) begin
            rob_burst_domain <= read_domain;
            burst_laddr      <= read_laddr;
            rob_burst_beats  <= {{(BURST_BEATS_W-1){1'b0}}, 1'b1};
            issue_line       <= read_line;
            issue_row        <= read_row;
            issue_fill       <= read_fill;
            issue_mshr       <= read_mshr;
        end else if (burstq_pop) begin
            rob_burst_domain <= row_domain;
            burst_laddr      <= row_laddr;
            rob_burst_beats  <= row_beats;
            issue_line       <= row_line;
            issue_row        <= row_row;
            issue_fill       <= 1'b0;
            issue_mshr       <= {MSHR_W{1'b0}};
        end
    end

endmodule
