// Row cache: 64 KB in 256 sets of four 64-byte ways, shared by all domains.
// Each line of a cacheable row is looked up once and answered by a hit write,
// a merge into the MSHR of a fill in flight, a fill read of its own or an
// uncached read. Fills are replayed to merged waiters and installed under the
// allocating domain's way mask, and table slots are invalidated by a sweep.
module emp_cache (
    clk,
    rst_n,
    regs_d_way_mask,
    regs_inval_valid,
    cache_inval_ready,
    regs_inval_slot,
    regs_inval_first,
    regs_inval_last,
    cache_inval_done,
    regs_s_inval_pending,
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
    cache_tag_free_valid,
    cache_tag_free_domain
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Configuration
    input wire [NUM_DOMAINS*CACHE_WAYS-1:0] regs_d_way_mask;

    // Invalidation
    input wire regs_inval_valid;
    output wire cache_inval_ready;
    input wire [SLOT_ID_W-1:0] regs_inval_slot;
    input wire [LINE_ADDR_W-1:0] regs_inval_first;
    input wire [LINE_ADDR_W-1:0] regs_inval_last;
    output wire cache_inval_done;
    input wire [NUM_SLOTS-1:0] regs_s_inval_pending;

    // Lookups
    input wire rob_lookup_valid;
    output wire cache_lookup_ready;
    input wire [DOMAIN_W-1:0] rob_lookup_domain;
    input wire [JSLOT_W-1:0] rob_lookup_jslot;
    input wire [SLOT_W-1:0] rob_lookup_slot;
    input wire [LINE_ADDR_W-1:0] rob_lookup_laddr;
    input wire [LINE_ID_W-1:0] rob_lookup_line;
    input wire [LINE_ID_W-1:0] rob_lookup_row;

    // One-beat reads issued by emp_rob
    output wire cache_rd_valid;
    input wire rob_cache_rd_ready;
    output wire [DOMAIN_W-1:0] cache_rd_domain;
    output wire [LINE_ADDR_W-1:0] cache_rd_laddr;
    output wire [LINE_ID_W-1:0] cache_rd_line;
    output wire [LINE_ID_W-1:0] cache_rd_row;
    output wire cache_rd_fill;
    output wire [MSHR_W-1:0] cache_rd_mshr;

    // Fill beats
    input wire rob_fill_valid;
    input wire [MSHR_W-1:0] rob_fill_mshr;
    input wire rob_fill_err;
    input wire [LINE_BITS-1:0] rob_fill_data;

    // Writes into reorder lines
    output wire cache_wr_valid;
    input wire rob_cache_wr_ready;
    output wire [LINE_ID_W-1:0] cache_wr_line;
    output wire [LINE_ID_W-1:0] cache_wr_row;
    output wire cache_wr_err;
    output wire [LINE_BITS-1:0] cache_wr_data;

    // Tag returns
    output wire cache_tag_free_valid;
    output wire [DOMAIN_W-1:0] cache_tag_free_domain;

    localparam RDQ_DEPTH = 4;
    localparam RDQ_CNT_W = 3;
    localparam RDQ_W = DOMAIN_W + LINE_ADDR_W + 2 * LINE_ID_W + 1 + MSHR_W;

    // Lookup to MSHR
    wire [LINE_ADDR_W-1:0] s1_laddr;
    wire                   cam_match;
    wire                   cam_accept;
    wire [MSHR_W-1:0]      cam_accept_id;
    wire [WAITER_W-1:0]    cam_accept_index;
    wire                   free_any;
    wire [MSHR_W-1:0]      free_id;
    wire                   alloc_valid;
    wire [MSHR_W-1:0]      alloc_id;
    wire                   merge_valid;
    wire [MSHR_W-1:0]      merge_id;
    wire [WAITER_W-1:0]    merge_index;
    wire [DOMAIN_W-1:0]    s1_domain;
    wire [JSLOT_W-1:0]     s1_jslot;
    wire [LINE_ID_W-1:0]   s1_line;
    wire [LINE_ID_W-1:0]   s1_row;
    wire                   s1_fire;
    wire                   s1_rd_valid;
    wire                   s1_rd_fill;
    wire                   s1_reserve;
    wire                   engine_hold;

    // Stage 2 and engine writes
    wire                   s2_write;
    wire [DOMAIN_W-1:0]    s2_domain;
    wire [LINE_ID_W-1:0]   s2_line;
    wire [LINE_ID_W-1:0]   s2_row;
    wire [LINE_BITS-1:0]   s2_data;
    wire                   eng_wr_valid;
    wire [DOMAIN_W-1:0]    eng_wr_domain;
    wire [LINE_ID_W-1:0]   eng_wr_line;
    wire [LINE_ID_W-1:0]   eng_wr_row;
    wire                   eng_wr_err;
    wire [LINE_BITS-1:0]   eng_wr_data;
    wire                   eng_rd_valid;
    wire [DOMAIN_W-1:0]    eng_rd_domain;
    wire [LINE_ADDR_W-1:0] eng_rd_laddr;
    wire [LINE_ID_W-1:0]   eng_rd_line;
    wire [LINE_ID_W-1:0]   eng_rd_row;
    wire [NUM_DOMAINS-1:0] outq_room_lookup;
    wire [NUM_DOMAINS-1:0] outq_room_engine;

    // Install
    wire                   inst_req;
    wire [LINE_ADDR_W-1:0] inst_laddr;
    wire [CACHE_WAYS-1:0]  inst_mask;
    wire [LINE_BITS-1:0]   inst_data;
    wire                   inst_done;
    wire                   inst_freeze;
    wire                   inst_load;
    wire [SET_W-1:0]       inst_load_set;

    // Sweep
    wire [MSHR_W-1:0]      mark_index;
    wire [LINE_ADDR_W-1:0] mark_laddr;
    wire                   mark_busy;
    wire                   mark_valid;
    wire [MSHR_W-1:0]      mark_id;
    wire                   walk_valid;
    wire [SET_W-1:0]       walk_set;
    wire                   walk_take;
    wire [LINE_ADDR_W-1:0] walk_lo;
    wire [ADDR_W-1:0]      walk_hi;

    // Reads queue
    wire [RDQ_CNT_W-1:0]   rdq_count;
    wire                   rd_room = (rdq_count != RDQ_DEPTH[RDQ_CNT_W-1:0]);
    wire                   rdq_in_ready;

    // A lookup of a slot goes uncached from the cycle its invalidation is
    // requested, because emp_regs sets the pending bit with the new values.
    wire [NUM_SLOTS-1:0]   inval_now = regs_s_inval_pending;

    emp_cache_lookup u_lookup (
        .clk               (clk),
        .rst_n             (rst_n),
        .rob_lookup_valid  (rob_lookup_valid),
        .cache_lookup_ready(cache_lookup_ready),
        .rob_lookup_domain (rob_lookup_domain),
        .rob_lookup_jslot  (rob_lookup_jslot),
        .rob_lookup_slot   (rob_lookup_slot),
        .rob_lookup_laddr  (rob_lookup_laddr),
        .rob_lookup_line   (rob_lookup_line),
        .rob_lookup_row    (rob_lookup_row),
        .regs_d_way_mask   (regs_d_way_mask),
        .inval_now         (inval_now),
        .s1_laddr          (s1_laddr),
        .cam_match         (cam_match),
        .cam_accept        (cam_accept),
        .cam_accept_id     (cam_accept_id),
        .cam_accept_index  (cam_accept_index),
        .free_any          (free_any),
        .free_id           (free_id),
        .alloc_valid       (alloc_valid),
        .alloc_id          (alloc_id),
        .merge_valid       (merge_valid),
        .merge_id          (merge_id),
        .merge_index       (merge_index),
        .s1_domain         (s1_domain),
        .s1_jslot          (s1_jslot),
        .s1_line           (s1_line),
        .s1_row            (s1_row),
        .rd_room           (rd_room),
        .s1_fire           (s1_fire),
        .s1_rd_valid       (s1_rd_valid),
        .s1_rd_fill        (s1_rd_fill),
        .outq_room_lookup  (outq_room_lookup),
        .s1_reserve        (s1_reserve),
        .s2_write          (s2_write),
        .s2_domain         (s2_domain),
        .s2_line           (s2_line),
        .s2_row            (s2_row),
        .s2_data           (s2_data),
        .engine_hold       (engine_hold),
        .inst_req          (inst_req),
        .inst_laddr        (inst_laddr),
        .inst_mask         (inst_mask),
        .inst_data         (inst_data),
        .inst_done         (inst_done),
        .inst_load         (inst_load),
        .inst_load_set     (inst_load_set),
        .walk_valid        (walk_valid),
        .walk_set          (walk_set),
        .walk_lo           (walk_lo),
        .walk_hi           (walk_hi),
        .walk_take         (walk_take)
    );

    emp_cache_mshr u_mshr (
        .clk             (clk),
        .rst_n           (rst_n),
        .regs_d_way_mask (regs_d_way_mask),
        .s1_laddr        (s1_laddr),
        .cam_match       (cam_match),
        .cam_accept      (cam_accept),
        .cam_accept_id   (cam_accept_id),
        .cam_accept_index(cam_accept_index),
        .free_any        (free_any),
        .free_id         (free_id),
        .alloc_valid     (alloc_valid),
        .alloc_id        (alloc_id),
        .merge_valid     (merge_valid),
        .merge_id        (merge_id),
        .merge_index     (merge_index),
        .s1_domain       (s1_domain),
        .s1_jslot        (s1_jslot),
        .s1_line         (s1_line),
        .s1_row          (s1_row),
        .rob_fill_valid  (rob_fill_valid),
        .rob_fill_mshr   (rob_fill_mshr),
        .rob_fill_err    (rob_fill_err),
        .rob_fill_data   (rob_fill_data),
        .mark_index      (mark_index),
        .mark_laddr      (mark_laddr),
        .mark_busy       (mark_busy),
        .mark_valid      (mark_valid),
        .mark_id         (mark_id),
        .inst_req        (inst_req),
        .inst_laddr      (inst_laddr),
        .inst_mask       (inst_mask),
        .inst_data       (inst_data),
        .inst_done       (inst_done),
        .inst_freeze     (inst_freeze),
        .inst_load       (inst_load),
        .inst_load_set   (inst_load_set),
        .s1_fire         (s1_fire),
        .s2_write        (s2_write),
        .outq_room_engine(outq_room_engine),
        .rd_room         (rd_room),
        .engine_hold     (engine_hold),
        .eng_wr_valid    (eng_wr_valid),
        .eng_wr_domain   (eng_wr_domain),
        .eng_wr_line     (eng_wr_line),
        .eng_wr_row      (eng_wr_row),
        .eng_wr_err      (eng_wr_err),
        .eng_wr_data     (eng_wr_data),
        .eng_rd_valid    (eng_rd_valid),
        .eng_rd_domain   (eng_rd_domain),
        .eng_rd_laddr    (eng_rd_laddr),
        .eng_rd_line     (eng_rd_line),
        .eng_rd_row      (eng_rd_row)
    );

    emp_cache_sweep u_sweep (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_inval_valid (regs_inval_valid),
        .cache_inval_ready(cache_inval_ready),
        .regs_inval_slot  (regs_inval_slot),
        .regs_inval_first (regs_inval_first),
        .regs_inval_last  (regs_inval_last),
        .cache_inval_done (cache_inval_done),
        .mark_index       (mark_index),
        .mark_laddr       (mark_laddr),
        .mark_busy        (mark_busy),
        .mark_valid       (mark_valid),
        .mark_id          (mark_id),
        .walk_valid       (walk_valid),
        .walk_set         (walk_set),
        .walk_take        (walk_take),
        .walk_lo          (walk_lo),
        .walk_hi          (walk_hi),
        .inst_freeze      (inst_freeze)
    );

    // Output queues
    // Stage 2 and the engine never write in the same cycle, because the engine
    // waits while stage 2 holds the port.
    emp_cache_outq u_outq (
        .clk                  (clk),
        .rst_n                (rst_n),
        .lookup_reserve       (s1_reserve),
        .lookup_domain        (s1_domain),
        .room_lookup          (outq_room_lookup),
        .room_engine          (outq_room_engine),
        .wr_valid             (s2_write || eng_wr_valid),
        .wr_from_engine       (eng_wr_valid),
        .wr_domain            (s2_write ? s2_domain : eng_wr_domain),
        .wr_line              (s2_write ? s2_line : eng_wr_line),
        .wr_row               (s2_write ? s2_row : eng_wr_row),
        .wr_err               (!s2_write && eng_wr_err),
        .wr_data              (s2_write ? s2_data : eng_wr_data),
        .cache_wr_valid       (cache_wr_valid),
        .rob_cache_wr_ready   (rob_cache_wr_ready),
        .cache_wr_line        (cache_wr_line),
        .cache_wr_row         (cache_wr_row),
        .cache_wr_err         (cache_wr_err),
        .cache_wr_data        (cache_wr_data),
        .cache_tag_free_valid (cache_tag_free_valid),
        .cache_tag_free_domain(cache_tag_free_domain)
    );

    // Reads for emp_rob
    // Stage 1 and the engine's re-issues share the queue, the engine only in
    // cycles when stage 1 does not go ahead.
    wire [RDQ_W-1:0] rdq_in = eng_rd_valid ?
        {eng_rd_domain, eng_rd_laddr, eng_rd_line, eng_rd_row, 1'b0, {MSHR_W{1'b0}}} :
        {s1_domain, s1_laddr, s1_line, s1_row, s1_rd_fill, s1_rd_fill ? alloc_id : {MSHR_W{1'b0}}};

    emp_cache_queue #(
        .WIDTH(RDQ_W),
        .DEPTH(RDQ_DEPTH),
        .CNT_W(RDQ_CNT_W)
    ) u_read_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (s1_rd_valid || eng_rd_valid),
        .in_ready (rdq_in_ready),
        .in_data  (rdq_in),
        .out_valid(cache_rd_valid),
        .out_ready(rob_cache_rd_ready),
        .out_data ({cache_rd_domain, cache_rd_laddr, cache_rd_line, cache_rd_row, cache_rd_fill, cache_rd_mshr}),
        .count    (rdq_count)
    );

endmodule
