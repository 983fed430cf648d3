// Reorder buffer. Granted items take lines from a free list and join their
// domain's row list in grant order (emp_rob_alloc). Row bursts, cache reads
// and cache writes fill the lines (emp_rob_lines), and we release the head
// row of any ready domain round robin, one line per cycle (emp_rob_release).
// Gradients and update rows travel like table rows, and a dropped or failed
// update row gives its update table entry back here.
module emp_rob (
    clk,
    rst_n,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_addr,
    sched_row_split,
    rob_burst_valid,
    rdq_burst_ready,
    rob_burst_domain,
    rob_burst_addr,
    rob_burst_beats,
    rdq_burst_tag,
    rdq_r_data,
    rdq_r_err,
    rdq_rob_valid,
    rdq_rob_tag,
    rdq_rob_last,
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
    rob_fill_valid,
    rob_fill_mshr,
    rob_fill_err,
    rob_fill_data,
    cache_wr_valid,
    rob_cache_wr_ready,
    cache_wr_line,
    cache_wr_row,
    cache_wr_err,
    cache_wr_data,
    rob_line_free_valid,
    rob_line_free_domain,
    rob_stop_valid,
    rob_stop_jslot,
    rob_bag_valid,
    rob_bag_domain,
    rob_bag_jslot,
    rob_bag_dim,
    wr_d_room,
    rob_line_valid,
    deq_line_ready,
    rob_line_data,
    rob_line_meta,
    rob_line_first,
    rob_line_last,
    rob_line_sb,
    rob_ent_free_valid,
    rob_ent_free_idx,
    wr_q_uroom,
    rob_urow_valid,
    rob_urow_jslot
);

    `include "emp_defs.vh"

    localparam SB_CNT_W = 2;
    localparam META_RAM_W = RM_W + SB_CNT_W + 2 * LINE_ID_W;

    input wire clk;
    input wire rst_n;

    // Granted items
    input wire sched_row_valid;
    output wire rob_row_ready;
    input wire [RM_W-1:0] sched_row_meta;
    input wire [ADDR_W-1:0] sched_row_addr;
    input wire [ROW_LINES_W-1:0] sched_row_split;

    // Row bursts and R beats
    output wire rob_burst_valid;
    input wire rdq_burst_ready;
    output wire [DOMAIN_W-1:0] rob_burst_domain;
    output wire [ADDR_W-1:0] rob_burst_addr;
    output wire [BURST_BEATS_W-1:0] rob_burst_beats;
    input wire [TAG_W-1:0] rdq_burst_tag;
    input wire [LINE_BITS-1:0] rdq_r_data;
    input wire rdq_r_err;
    input wire rdq_rob_valid;
    input wire [TAG_W-1:0] rdq_rob_tag;
    input wire rdq_rob_last;

    // Cache lookups
    output wire rob_lookup_valid;
    input wire cache_lookup_ready;
    output wire [DOMAIN_W-1:0] rob_lookup_domain;
    output wire [JSLOT_W-1:0] rob_lookup_jslot;
    output wire [SLOT_W-1:0] rob_lookup_slot;
    output wire [LINE_ADDR_W-1:0] rob_lookup_laddr;
    output wire [LINE_ID_W-1:0] rob_lookup_line;
    output wire [LINE_ID_W-1:0] rob_lookup_row;

    // One-beat reads for the cache
    input wire cache_rd_valid;
    output wire rob_cache_rd_ready;
    input wire [DOMAIN_W-1:0] cache_rd_domain;
    input wire [LINE_ADDR_W-1:0] cache_rd_laddr;
    input wire [LINE_ID_W-1:0] cache_rd_line;
    input wire [LINE_ID_W-1:0] cache_rd_row;
    input wire cache_rd_fill;
    input wire [MSHR_W-1:0] cache_rd_mshr;

    // Fill copies
    output wire rob_fill_valid;
    output wire [MSHR_W-1:0] rob_fill_mshr;
    output wire rob_fill_err;
    output wire [LINE_BITS-1:0] rob_fill_data;

    // Cache writes into lines
    input wire cache_wr_valid;
    output wire rob_cache_wr_ready;
    input wire [LINE_ID_W-1:0] cache_wr_line;
    input wire [LINE_ID_W-1:0] cache_wr_row;
    input wire cache_wr_err;
    input wire [LINE_BITS-1:0] cache_wr_data;

    // Line returns and job stops
    output wire rob_line_free_valid;
    output wire [DOMAIN_W-1:0] rob_line_free_domain;
    output wire rob_stop_valid;
    output wire [JSLOT_W-1:0] rob_stop_jslot;

    // Bag starts and output room
    output wire rob_bag_valid;
    output wire [DOMAIN_W-1:0] rob_bag_domain;
    output wire [JSLOT_W-1:0] rob_bag_jslot;
    output wire [DIM_W-1:0] rob_bag_dim;
    input wire [NUM_DOMAINS-1:0] wr_d_room;

    // Released lines
    output wire rob_line_valid;
    input wire deq_line_ready;
    output wire [LINE_BITS-1:0] rob_line_data;
    output wire [RM_W-1:0] rob_line_meta;
    output wire rob_line_first;
    output wire rob_line_last;
    output wire rob_line_sb;

    // Update table entries and update row room
    output wire rob_ent_free_valid;
    output wire [ENT_W-1:0] rob_ent_free_idx;
    input wire [NUM_QUEUES-1:0] wr_q_uroom;
    output wire rob_urow_valid;
    output wire [JSLOT_W-1:0] rob_urow_jslot;

    // Out of reset one cycle after rst_n rises
    reg running;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            running <= 1'b0;
        end else begin
            running <= 1'b1;
        end
    end

    // Free list
    // After reset the lines are handed out in order from a counter. Every
    // freed line then goes through a FIFO in RAM whose head is read ahead, so
    // a line freed in cycle t can be taken again from cycle t + 2.

    reg  [LINE_CNT_W-1:0]  init_line;
    reg  [LINE_ID_W-1:0]   free_wr_ptr;
    reg  [LINE_ID_W-1:0]   free_rd_ptr;
    reg  [LINE_CNT_W-1:0]  free_ram_count;
    reg                    free_head_valid;

    wire                   alloc_step;
    wire                   free_push;
    wire [LINE_ID_W-1:0]   free_push_line;
    wire [LINE_ID_W-1:0]   free_head_line;

    wire                   init_left = (init_line != ROB_LINES[LINE_CNT_W-1:0]);
    wire                   free_empty = !init_left && !free_head_valid;
    wire [LINE_ID_W-1:0]   alloc_line = init_left ? init_line[LINE_ID_W-1:0] : free_head_line;
    wire                   free_pop = alloc_step && !init_left;
    wire                   free_load = (!free_head_valid || free_pop) &&
                                       (free_ram_count != {LINE_CNT_W{1'b0}});

    emp_ram_1r1w #(
        .WIDTH (LINE_ID_W),
        .DEPTH (ROB_LINES),
        .ADDR_W(LINE_ID_W)
    ) u_free_ram (
        .clk  (clk),
        .re   (free_load),
        .raddr(free_rd_ptr),
        .rdata(free_head_line),
        .we   (free_push),
        .waddr(free_wr_ptr),
        .wdata(free_push_line)
    );

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            init_line       <= {LINE_CNT_W{1'b0}};
            free_wr_ptr     <= {LINE_ID_W{1'b0}};
            free_rd_ptr     <= {LINE_ID_W{1'b0}};
            free_ram_count  <= {LINE_CNT_W{1'b0}};
            free_head_valid <= 1'b0;
        end else begin
            if (alloc_step && init_left) begin
                init_line <= init_line + 1'b1;
            end
            if (free_push) begin
                free_wr_ptr <= free_wr_ptr + 1'b1;
            end
            if (free_load) begin
                free_rd_ptr <= free_rd_ptr + 1'b1;
            end
            if (free_push && !free_load) begin
                free_ram_count <= free_ram_count + 1'b1;
            end else if (free_load && !free_push) begin
                free_ram_count <= free_ram_count - 1'b1;
            end
            if (free_load) begin
                free_head_valid <= 1'b1;
            end else if (free_pop) begin
                free_head_valid <= 1'b0;
            end
        end
    end

    // Allocation, lookups and bursts

    wire                   alloc_at_first;
    wire [LINE_ID_W-1:0]   alloc_prev_line;
    wire [LINE_ID_W-1:0]   alloc_row_line;
    wire                   alloc_done;
    wire [DOMAIN_W-1:0]    alloc_domain;
    wire                   alloc_is_row;
    wire [ROW_LINES_W-1:0] alloc_lines;
    wire [META_RAM_W-1:0]  meta_wdata;
    wire                   issue_valid;
    wire [LINE_ID_W-1:0]   issue_line;
    wire [LINE_ID_W-1:0]   issue_row;
    wire                   issue_fill;
    wire [MSHR_W-1:0]      issue_mshr;

    emp_rob_alloc u_alloc (
        .clk               (clk),
        .rst_n             (rst_n),
        .running           (running),
        .sched_row_valid   (sched_row_valid),
        .rob_row_ready     (rob_row_ready),
        .sched_row_meta    (sched_row_meta),
        .sched_row_addr    (sched_row_addr),
        .sched_row_split   (sched_row_split),
        .free_empty        (free_empty),
        .free_line         (alloc_line),
        .alloc_step        (alloc_step),
        .alloc_at_first    (alloc_at_first),
        .alloc_prev_line   (alloc_prev_line),
        .alloc_row_line    (alloc_row_line),
        .alloc_done        (alloc_done),
        .alloc_domain      (alloc_domain),
        .alloc_is_row      (alloc_is_row),
        .alloc_lines       (alloc_lines),
        .meta_wdata        (meta_wdata),
        .rob_lookup_valid  (rob_lookup_valid),
        .cache_lookup_ready(cache_lookup_ready),
        .rob_lookup_domain (rob_lookup_domain),
        .rob_lookup_jslot  (rob_lookup_jslot),
        .rob_lookup_slot   (rob_lookup_slot),
        .rob_lookup_laddr  (rob_lookup_laddr),
        .rob_lookup_line   (rob_lookup_line),
        .rob_lookup_row    (rob_lookup_row),
        .cache_rd_valid    (cache_rd_valid),
        .rob_cache_rd_ready(rob_cache_rd_ready),
        .cache_rd_domain   (cache_rd_domain),
        .cache_rd_laddr    (cache_rd_laddr),
        .cache_rd_line     (cache_rd_line),
        .cache_rd_row      (cache_rd_row),
        .cache_rd_fill     (cache_rd_fill),
        .cache_rd_mshr     (cache_rd_mshr),
        .rob_burst_valid   (rob_burst_valid),
        .rdq_burst_ready   (rdq_burst_ready),
        .rob_burst_domain  (rob_burst_domain),
        .rob_burst_addr    (rob_burst_addr),
        .rob_burst_beats   (rob_burst_beats),
        .issue_valid       (issue_valid),
        .issue_line        (issue_line),
        .issue_row         (issue_row),
        .issue_fill        (issue_fill),
        .issue_mshr        (issue_mshr)
    );

    // Line links, tags, arrivals and data

    wire [ROB_LINES-1:0]   arrived;
    wire [ROB_LINES-1:0]   row_err;
    wire [LINE_ID_W-1:0]   walk_line;
    wire [LINE_ID_W-1:0]   walk_next_line;
    wire                   data_re;
    wire [LINE_ID_W-1:0]   data_raddr;
    wire [LINE_BITS-1:0]   data_rdata;

    emp_rob_lines u_lines (
        .clk               (clk),
        .rst_n             (rst_n),
        .running           (running),
        .alloc_step        (alloc_step),
        .alloc_at_first    (alloc_at_first),
        .alloc_line        (alloc_line),
        .alloc_prev_line   (alloc_prev_line),
        .alloc_is_row      (alloc_is_row),
        .alloc_lines       (alloc_lines),
        .walk_read         (free_push),
        .issue_valid       (issue_valid),
        .rdq_burst_tag     (rdq_burst_tag),
        .issue_line        (issue_line),
        .issue_row         (issue_row),
        .issue_fill        (issue_fill),
        .issue_mshr        (issue_mshr),
        .rdq_r_data        (rdq_r_data),
        .rdq_r_err         (rdq_r_err),
        .rdq_rob_valid     (rdq_rob_valid),
        .rdq_rob_tag       (rdq_rob_tag),
        .rdq_rob_last      (rdq_rob_last),
        .cache_wr_valid    (cache_wr_valid),
        .rob_cache_wr_ready(rob_cache_wr_ready),
        .cache_wr_line     (cache_wr_line),
        .cache_wr_row      (cache_wr_row),
        .cache_wr_err      (cache_wr_err),
        .cache_wr_data     (cache_wr_data),
        .rob_fill_valid    (rob_fill_valid),
        .rob_fill_mshr     (rob_fill_mshr),
        .rob_fill_err      (rob_fill_err),
        .rob_fill_data     (rob_fill_data),
        .arrived           (arrived),
        .row_err           (row_err),
        .walk_line         (walk_line),
        .walk_next_line    (walk_next_line),
        .data_re           (data_re),
        .data_raddr        (data_raddr),
        .data_rdata        (data_rdata)
    );

    // Release

    wire                   sel_fire;
    wire [DOMAIN_W-1:0]    sel_domain;
    wire [LINE_ID_W-1:0]   sel_line;

    emp_rob_release u_release (
        .clk                 (clk),
        .rst_n               (rst_n),
        .alloc_done          (alloc_done),
        .alloc_domain        (alloc_domain),
        .alloc_row_line      (alloc_row_line),
        .meta_wdata          (meta_wdata),
        .arrived             (arrived),
        .row_err             (row_err),
        .wr_d_room           (wr_d_room),
        .walk_line           (walk_line),
        .walk_next_line      (walk_next_line),
        .data_re             (data_re),
        .data_raddr          (data_raddr),
        .data_rdata          (data_rdata),
        .free_push           (free_push),
        .free_push_line      (free_push_line),
        .sel_fire            (sel_fire),
        .sel_domain          (sel_domain),
        .sel_line            (sel_line),
        .rob_line_free_valid (rob_line_free_valid),
        .rob_line_free_domain(rob_line_free_domain),
        .rob_stop_valid      (rob_stop_valid),
        .rob_stop_jslot      (rob_stop_jslot),
        .rob_bag_valid       (rob_bag_valid),
        .rob_bag_domain      (rob_bag_domain),
        .rob_bag_jslot       (rob_bag_jslot),
        .rob_bag_dim         (rob_bag_dim),
        .rob_line_valid      (rob_line_valid),
        .deq_line_ready      (deq_line_ready),
        .rob_line_data       (rob_line_data),
        .rob_line_meta       (rob_line_meta),
        .rob_line_first      (rob_line_first),
        .rob_line_last       (rob_line_last),
        .rob_line_sb         (rob_line_sb),
        .rob_ent_free_valid  (rob_ent_free_valid),
        .rob_ent_free_idx    (rob_ent_free_idx),
        .wr_q_uroom          (wr_q_uroom),
        .rob_urow_valid      (rob_urow_valid),
        .rob_urow_jslot      (rob_urow_jslot)
    );

endmodule
