// Line state of the reorder buffer: line links, tag lines, arrival counts and
// the data banks. An R beat finds its line from its tag a cycle after it
// arrives, is written there, and moves its tag one line along the row. The
// row's arrival count at its first line drops in that same cycle, and a cache
// write takes the data bank that the beat leaves free.
module emp_rob_lines (
    clk,
    rst_n,
    running,
    alloc_step,
    alloc_at_first,
    alloc_line,
    alloc_prev_line,
    alloc_is_row,
    alloc_lines,
    walk_read,
    issue_valid,
    rdq_burst_tag,
    issue_line,
    issue_row,
    issue_fill,
    issue_mshr,
    rdq_r_data,
    rdq_r_err,
    rdq_rob_valid,
    rdq_rob_tag,
    rdq_rob_last,
    cache_wr_valid,
    rob_cache_wr_ready,
    cache_wr_line,
    cache_wr_row,
    cache_wr_err,
    cache_wr_data,
    rob_fill_valid,
    rob_fill_mshr,
    rob_fill_err,
    rob_fill_data,
    arrived,
    row_err,
    walk_line,
    walk_next_line,
    data_re,
    data_raddr,
    data_rdata
);

    `include "emp_defs.vh"

    localparam BANK_LINES = ROB_LINES / 2;
    localparam BANK_ADDR_W = LINE_ID_W - 1;
    localparam ISSUE_RAM_W = 2 * LINE_ID_W + 1 + MSHR_W;

    input wire clk;
    input wire rst_n;
    input wire running;
    input wire alloc_step;
    input wire alloc_at_first;
    input wire [LINE_ID_W-1:0] alloc_line;
    input wire [LINE_ID_W-1:0] alloc_prev_line;
    input wire alloc_is_row;
    input wire [ROW_LINES_W-1:0] alloc_lines;
    input wire walk_read;
    input wire issue_valid;
    input wire [TAG_W-1:0] rdq_burst_tag;
    input wire [LINE_ID_W-1:0] issue_line;
    input wire [LINE_ID_W-1:0] issue_row;
    input wire issue_fill;
    input wire [MSHR_W-1:0] issue_mshr;
    input wire [LINE_BITS-1:0] rdq_r_data;
    input wire rdq_r_err;
    input wire rdq_rob_valid;
    input wire [TAG_W-1:0] rdq_rob_tag;
    input wire rdq_rob_last;
    input wire cache_wr_valid;
    output wire rob_cache_wr_ready;
    input wire [LINE_ID_W-1:0] cache_wr_line;
    input wire [LINE_ID_W-1:0] cache_wr_row;
    input wire cache_wr_err;
    input wire [LINE_BITS-1:0] cache_wr_data;
    output wire rob_fill_valid;
    output wire [MSHR_W-1:0] rob_fill_mshr;
    output wire rob_fill_err;
    output reg [LINE_BITS-1:0] rob_fill_data;
    output reg [ROB_LINES-1:0] arrived;
    output reg [ROB_LINES-1:0] row_err;
    input wire [LINE_ID_W-1:0] walk_line;
    output wire [LINE_ID_W-1:0] walk_next_line;
    input wire data_re;
    input wire [LINE_ID_W-1:0] data_raddr;
    output wire [LINE_BITS-1:0] data_rdata;

    genvar g;

    // Arrival counts
    // A row's count can drop for an R beat and a cache write in one cycle,
    // which would need two read-modify-writes of a RAM, so the counts stay in
    // flops.
    reg  [ROB_LINES*ROW_LINES_W-1:0] pending;

    wire                  link_write = alloc_step && !alloc_at_first;

    // Release walk copy of the line links
    emp_ram_1r1w #(
        .WIDTH (LINE_ID_W),
        .DEPTH (ROB_LINES),
        .ADDR_W(LINE_ID_W)
    ) u_walk_link_ram (
        .clk  (clk),
        .re   (walk_read),
        .raddr(walk_line),
        .rdata(walk_next_line),
        .we   (link_write),
        .waddr(alloc_prev_line),
        .wdata(alloc_line)
    );

    // Beat stage 0: tag reads
    // The first beat after a burst is issued takes the burst's first line
    // from the issue RAM. Every later beat takes the line that the beat
    // before it advanced to, from the current-line RAM or from one of the two
    // bypasses below.
    reg  [NUM_TAGS-1:0]   tag_fresh;
    reg                   count_valid;
    reg                   count_err;
    reg  [TAG_W-1:0]      beat_tag_s1;
    reg                   beat_last_s1;
    reg                   beat_fresh_s1;
    wire [LINE_ID_W-1:0]  issue_first_line;
    wire [LINE_ID_W-1:0]  count_row;
    wire                  count_fill;
    wire [MSHR_W-1:0]     count_mshr;
    wire [LINE_ID_W-1:0]  current_line;

    reg                   advance_valid_s2;
    reg  [TAG_W-1:0]      advance_tag_s2;
    wire [LINE_ID_W-1:0]  advance_line_s2;
    reg                   written_valid;
    reg  [TAG_W-1:0]      written_tag;
    reg  [LINE_ID_W-1:0]  written_line;

    emp_ram_1r1w #(
        .WIDTH (ISSUE_RAM_W),
        .DEPTH (NUM_TAGS),
        .ADDR_W(TAG_W)
    ) u_issue_ram (
        .clk  (clk),
        .re   (rdq_rob_valid),
        .raddr(rdq_rob_tag),
        .rdata({issue_first_line, count_row, count_fill, count_mshr}),
        .we   (issue_valid),
        .waddr(rdq_burst_tag),
        .wdata({issue_line, issue_row, issue_fill, issue_mshr})
    );

    emp_ram_1r1w #(
        .WIDTH (LINE_ID_W),
        .DEPTH (NUM_TAGS),
        .ADDR_W(TAG_W)
    ) u_current_ram (
        .clk  (clk),
        .re   (rdq_rob_valid),
        .raddr(rdq_rob_tag),
        .rdata(current_line),
        .we   (advance_valid_s2),
        .waddr(advance_tag_s2),
        .wdata(advance_line_s2)
    );

    // A new burst on a tag overrides what is left of its previous burst
    generate
        for (g = 0; g < NUM_TAGS; g = g + 1) begin : g_tag
            localparam [TAG_W-1:0] TAG = g;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    tag_fresh[g] <= 1'b0;
                end else if (issue_valid && (rdq_burst_tag == TAG)) begin
                    tag_fresh[g] <= 1'b1;
                end else if (rdq_rob_valid && (rdq_rob_tag == TAG)) begin
                    tag_fresh[g] <= 1'b0;
                end
            end
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            count_valid <= 1'b0;
        end else begin
            count_valid <= rdq_rob_valid;
        end
    end

    always @(posedge clk) begin
        if (rdq_rob_valid) begin
            count_err     <= rdq_r_err;
            beat_tag_s1   <= rdq_rob_tag;
            beat_last_s1  <= rdq_rob_last;
            beat_fresh_s1 <= tag_fresh[rdq_rob_tag];
            rob_fill_data <= rdq_r_data;
        end
    end

    // Beat stage 1: line, data write and link read
    // The RAMs return the line as it was a cycle before the read, so the
    // advances of the two beats ahead of this one are taken from stage 2 and
    // from the write register.
    wire                  bypass_s2 = advance_valid_s2 && (advance_tag_s2 == beat_tag_s1);
    wire                  bypass_written = written_valid && (written_tag == beat_tag_s1);
    wire [LINE_ID_W-1:0]  beat_line = beat_fresh_s1 ? issue_first_line :
                                      bypass_s2 ? advance_line_s2 :
                                      bypass_written ? written_line : current_line;
    wire                  beat_advance = count_valid && !beat_last_s1;

    emp_ram_1r1w #(
        .WIDTH (LINE_ID_W),
        .DEPTH (ROB_LINES),
        .ADDR_W(LINE_ID_W)
    ) u_beat_link_ram (
        .clk  (clk),
        .re   (beat_advance),
        .raddr(beat_line),
        .rdata(advance_line_s2),
        .we   (link_write),
        .waddr(alloc_prev_line),
        .wdata(alloc_line)
    );

    // Beat stage 2: current line write
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            advance_valid_s2 <= 1'b0;
            written_valid    <= 1'b0;
        end else begin
            advance_valid_s2 <= beat_advance;
            written_valid    <= advance_valid_s2;
        end
    end

    always @(posedge clk) begin
        if (beat_advance) begin
            advance_tag_s2 <= beat_tag_s1;
        end
        if (advance_valid_s2) begin
            written_tag  <= advance_tag_s2;
            written_line <= advance_line_s2;
        end
    end

    // The R beat always takes its bank
    wire cache_wr_fire = cache_wr_valid && rob_cache_wr_ready;

    assign rob_cache_wr_ready = running && !(count_valid && (beat_line[0] == cache_wr_line[0]));

    // Fill copy for the cache
    // Every beat is copied, because whether it is a fill is known only from
    // the issue RAM a cycle later.
    assign rob_fill_valid = count_valid && count_fill;
    assign rob_fill_mshr  = count_mshr;
    assign rob_fill_err   = count_err;

    // Arrival counts and error flags, kept at the row's first line
    generate
        for (g = 0; g < ROB_LINES; g = g + 1) begin : g_line
            localparam [LINE_ID_W-1:0] LINE = g;

            wire start = alloc_step && alloc_at_first && (alloc_line == LINE);
            wire dec_r = count_valid && (count_row == LINE);
            wire dec_c = cache_wr_fire && (cache_wr_row == LINE);
            wire [ROW_LINES_W-1:0] dec = {{(ROW_LINES_W-1){1'b0}}, dec_r} + {{(ROW_LINES_W-1){1'b0}}, dec_c};
            wire [ROW_LINES_W-1:0] left = pending[g*ROW_LINES_W +: ROW_LINES_W];

            always @(posedge clk) begin
                if (start) begin
                    pending[g*ROW_LINES_W +: ROW_LINES_W] <= alloc_is_row ? alloc_lines : {ROW_LINES_W{1'b0}};
                    row_err[g] <= 1'b0;
                end else if (dec_r || dec_c) begin
                    pending[g*ROW_LINES_W +: ROW_LINES_W] <= left - dec;
                    row_err[g] <= row_err[g] || (dec_r && count_err) || (dec_c && cache_wr_err);
                end
            end

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    arrived[g] <= 1'b0;
                end else if (start) begin
                    arrived[g] <= !alloc_is_row;
                end else if (dec_r || dec_c) begin
                    arrived[g] <= (left == dec);
                end
            end
        end
    endgenerate

    // Data banks by line bit 0
    reg                   read_bank;
    wire [LINE_BITS-1:0]  bank_rdata [0:1];

    generate
        for (g = 0; g < 2; g = g + 1) begin : g_bank
            wire r_we = count_valid && (beat_line[0] == g[0]);
            wire c_we = cache_wr_fire && (cache_wr_line[0] == g[0]);

            emp_ram_1r1w #(
                .WIDTH (LINE_BITS),
                .DEPTH (BANK_LINES),
                .ADDR_W(BANK_ADDR_W)
            ) u_data_ram (
                .clk  (clk),
                .re   (data_re && (data_raddr[0] == g[0])),
                .raddr(data_raddr[LINE_ID_W-1:1]),
                .rdata(bank_rdata[g]),
                .we   (r_we || c_we),
                .waddr(r_we ? beat_line[LINE_ID_W-1:1] : cache_wr_line[LINE_ID_W-1:1]),
                .wdata(r_we ? rob_fill_data : cache_wr_data)
            );
        end
    endgenerate

    always @(posedge clk) begin
        if (data_re) begin
            read_bank <= data_raddr[0];
        end
    end

    assign data_rdata = bank_rdata[read_bank];

endmodule
