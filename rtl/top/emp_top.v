// Emplectite-EGR embedding gather-and-reduction engine.
// Descriptors, index arrays and rows come in over one AXI4 read port, pooled
// vectors and completion records go out on its write channels, and software
// drives everything through APB registers. Every inter-unit bus is named for
// the unit that drives it.
module emp_top (
    input  wire         clk,
    input  wire         rst_n,

    // APB4 slave
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [15:0]  apb_paddr,
    input  wire [31:0]  apb_pwdata,
    input  wire [3:0]   apb_pstrb,
    input  wire [2:0]   apb_pprot,
    output wire [31:0]  apb_prdata,
    output wire         apb_pready,
    output wire         apb_pslverr,

    // AXI4 master, read address
    output wire [5:0]   axi_arid,
    output wire [47:0]  axi_araddr,
    output wire [7:0]   axi_arlen,
    output wire [2:0]   axi_arsize,
    output wire [1:0]   axi_arburst,
    output wire         axi_arlock,
    output wire [3:0]   axi_arcache,
    output wire [2:0]   axi_arprot,
    output wire         axi_arvalid,
    input  wire         axi_arready,

    // AXI4 master, read data
    input  wire [5:0]   axi_rid,
    input  wire [511:0] axi_rdata,
    input  wire [1:0]   axi_rresp,
    input  wire         axi_rlast,
    input  wire         axi_rvalid,
    output wire         axi_rready,

    // AXI4 master, write address
    output wire [5:0]   axi_awid,
    output wire [47:0]  axi_awaddr,
    output wire [7:0]   axi_awlen,
    output wire [2:0]   axi_awsize,
    output wire [1:0]   axi_awburst,
    output wire         axi_awlock,
    output wire [3:0]   axi_awcache,
    output wire [2:0]   axi_awprot,
    output wire         axi_awvalid,
    input  wire         axi_awready,

    // AXI4 master, write data
    output wire [511:0] axi_wdata,
    output wire [63:0]  axi_wstrb,
    output wire         axi_wlast,
    output wire         axi_wvalid,
    input  wire         axi_wready,

    // AXI4 master, write response
    input  wire [5:0]   axi_bid,
    input  wire [1:0]   axi_bresp,
    input  wire         axi_bvalid,
    output wire         axi_bready,

    // One level interrupt per queue
    output wire [15:0]  irq
);

    `include "emp_defs.vh"

    wire rst_sync_n;
    wire apb_rst_n;

    // Configuration from emp_regs
    wire [NUM_QUEUES*ADDR_W-1:0]      regs_q_ring_base;
    wire [NUM_QUEUES*ADDR_W-1:0]      regs_q_cpl_base;
    wire [NUM_QUEUES*RING_LOG2_W-1:0] regs_q_log2size;
    wire [NUM_QUEUES*DOMAIN_W-1:0]    regs_q_domain;
    wire [NUM_QUEUES-1:0]             regs_q_oob_fault;
    wire [NUM_QUEUES-1:0]             regs_q_enable;
    wire [NUM_QUEUES*RING_PTR_W-1:0]  regs_q_tail;
    wire [NUM_QUEUES-1:0]             regs_q_abort;
    wire [NUM_DOMAINS*WEIGHT_W-1:0]   regs_d_weight;
    wire [NUM_DOMAINS*TAG_CNT_W-1:0]  regs_d_tag_rsv;
    wire [NUM_DOMAINS*TAG_CNT_W-1:0]  regs_d_tag_max;
    wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_rsv;
    wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_max;
    wire [NUM_DOMAINS*4-1:0]          regs_d_way_mask;
    wire [NUM_WINDOWS*ADDR_W-1:0]     regs_w_base;
    wire [NUM_WINDOWS*ADDR_W-1:0]     regs_w_size;
    wire [NUM_SLOTS*ADDR_W-1:0]       regs_s_base;
    wire [NUM_SLOTS*ROWS_W-1:0]       regs_s_rows;
    wire [NUM_SLOTS*STRIDE_W-1:0]     regs_s_stride;
    wire [NUM_SLOTS*DIM_W-1:0]        regs_s_dim;
    wire [NUM_SLOTS*FMT_W-1:0]        regs_s_fmt;
    wire [NUM_SLOTS-1:0]              regs_s_cacheable;
    wire [NUM_SLOTS-1:0]              regs_s_valid;
    wire                              regs_inval_valid;
    wire [SLOT_ID_W-1:0]              regs_inval_slot;
    wire [LINE_ADDR_W-1:0]            regs_inval_first;
    wire [LINE_ADDR_W-1:0]            regs_inval_last;
    wire [NUM_SLOTS-1:0]              regs_s_inval_pending;
    wire [NUM_SLOTS-1:0]              regs_s_update;
    wire [NUM_SLOTS-1:0]              regs_s_state;
    wire [NUM_DOMAINS*ENT_CNT_W-1:0]  regs_d_ent_rsv;
    wire [NUM_DOMAINS*ENT_CNT_W-1:0]  regs_d_ent_max;

    // Queue state from emp_dfetch and emp_abort
    wire [NUM_QUEUES*RING_PTR_W-1:0]  dfetch_q_head;
    wire [NUM_QUEUES-1:0]             dfetch_q_busy;
    wire [NUM_QUEUES-1:0]             abort_q_stop;
    wire [NUM_QUEUES-1:0]             abort_q_done;

    // Descriptor reads, emp_dfetch to emp_sched
    wire                              dfetch_rd_valid;
    wire                              sched_dfetch_rd_ready;
    wire [QUEUE_W-1:0]                dfetch_rd_queue;
    wire [DOMAIN_W-1:0]               dfetch_rd_domain;
    wire [ADDR_W-1:0]                 dfetch_rd_addr;
    wire [DSLOT_W-1:0]                dfetch_rd_dslot;
    wire [NUM_DOMAINS-1:0]            sched_dfetch_room;

    // Jobs, emp_dfetch to emp_idx and emp_wr
    wire                              dfetch_job_valid;
    wire                              idx_job_ready;
    wire [JSLOT_W-1:0]                dfetch_job_jslot;
    wire [DOMAIN_W-1:0]               dfetch_job_domain;
    wire [SLOT_W-1:0]                 dfetch_job_slot;
    wire                              dfetch_job_cacheable;
    wire [CODE_W-1:0]                 dfetch_job_code;
    wire [DETAIL_W-1:0]               dfetch_job_detail;
    wire [ADDR_W-1:0]                 dfetch_job_row_base;
    wire [ROWS_W-1:0]                 dfetch_job_rows;
    wire [STRIDE_W-1:0]               dfetch_job_stride;
    wire [DIM_W-1:0]                  dfetch_job_dim;
    wire [FMT_W-1:0]                  dfetch_job_fmt;
    wire [MODE_W-1:0]                 dfetch_job_mode;
    wire                              dfetch_job_idx64;
    wire                              dfetch_job_off64;
    wire                              dfetch_job_oob_fault;
    wire [COUNT_W-1:0]                dfetch_job_num_bags;
    wire [COUNT_W-1:0]                dfetch_job_num_indices;
    wire [ADDR_W-1:0]                 dfetch_job_index_addr;
    wire [ADDR_W-1:0]                 dfetch_job_offset_addr;
    wire [ADDR_W-1:0]                 dfetch_job_weight_addr;
    wire [ADDR_W-1:0]                 dfetch_job_out_addr;
    wire                              dfetch_job_out_bf16;
    wire [COOKIE_W-1:0]               dfetch_job_cookie;
    wire [ADDR_W-1:0]                 dfetch_job_cpl_addr;
    wire                              dfetch_job_phase;
    wire                              dfetch_job_update;
    wire                              dfetch_job_adagrad;
    wire [FP_W-1:0]                   dfetch_job_lr;
    wire [FP_W-1:0]                   dfetch_job_eps;

    // Array reads, emp_idx to emp_sched
    wire                              idx_rd_valid;
    wire                              sched_idx_rd_ready;
    wire [QUEUE_W-1:0]                idx_rd_queue;
    wire [DOMAIN_W-1:0]               idx_rd_domain;
    wire [ADDR_W-1:0]                 idx_rd_addr;
    wire [CTL_BEATS_W-1:0]            idx_rd_beats;
    wire [STAGE_ID_W-1:0]             idx_rd_sline;
    wire [NUM_DOMAINS-1:0]            sched_idx_room;

    // Row request heads, emp_idx to emp_sched
    wire [NUM_QUEUES-1:0]             idx_row_valid;
    wire [NUM_QUEUES*RM_W-1:0]        idx_row_meta;
    wire [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr;
    wire [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    wire [NUM_QUEUES-1:0]             sched_row_pop;

    // Control read grants, emp_sched to emp_rdq
    wire                              sched_ctl_valid;
    wire                              rdq_ctl_ready;
    wire [DOMAIN_W-1:0]               sched_ctl_domain;
    wire [ADDR_W-1:0]                 sched_ctl_addr;
    wire [CTL_BEATS_W-1:0]            sched_ctl_beats;
    wire [DEST_W-1:0]                 sched_ctl_dest;
    wire [STAGE_ID_W-1:0]             sched_ctl_dest_id;

    // Row grants, emp_sched to emp_rob
    wire                              sched_row_valid;
    wire                              rob_row_ready;
    wire [RM_W-1:0]                   sched_row_meta;
    wire [ADDR_W-1:0]                 sched_row_addr;
    wire [ROW_LINES_W-1:0]            sched_row_split;

    // Row bursts, emp_rob to emp_rdq
    wire                              rob_burst_valid;
    wire                              rdq_burst_ready;
    wire [DOMAIN_W-1:0]               rob_burst_domain;
    wire [ADDR_W-1:0]                 rob_burst_addr;
    wire [BURST_BEATS_W-1:0]          rob_burst_beats;
    wire [TAG_W-1:0]                  rdq_burst_tag;

    // Read data routed by tag from emp_rdq
    wire [LINE_BITS-1:0]              rdq_r_data;
    wire                              rdq_r_err;
    wire                              rdq_desc_valid;
    wire [DSLOT_W-1:0]                rdq_desc_dslot;
    wire                              rdq_stage_valid;
    wire [STAGE_ID_W-1:0]             rdq_stage_line;
    wire                              rdq_rob_valid;
    wire [TAG_W-1:0]                  rdq_rob_tag;
    wire                              rdq_rob_last;

    // Resource returns to emp_sched
    wire                              rdq_tag_free_valid;
    wire [DOMAIN_W-1:0]               rdq_tag_free_domain;
    wire                              rob_line_free_valid;
    wire [DOMAIN_W-1:0]               rob_line_free_domain;

    // Job stop after a row read error, emp_rob to emp_idx
    wire                              rob_stop_valid;
    wire [JSLOT_W-1:0]                rob_stop_jslot;

    // Released lines, emp_rob to emp_deq
    wire                              rob_line_valid;
    wire                              deq_line_ready;
    wire [LINE_BITS-1:0]              rob_line_data;
    wire [RM_W-1:0]                   rob_line_meta;
    wire                              rob_line_first;
    wire                              rob_line_last;
    wire                              rob_line_sb;

    // Cache lookups and fill beats, emp_rob to the row cache
    wire                              rob_lookup_valid;
    wire [DOMAIN_W-1:0]               rob_lookup_domain;
    wire [JSLOT_W-1:0]                rob_lookup_jslot;
    wire [SLOT_W-1:0]                 rob_lookup_slot;
    wire [LINE_ADDR_W-1:0]            rob_lookup_laddr;
    wire [LINE_ID_W-1:0]              rob_lookup_line;
    wire [LINE_ID_W-1:0]              rob_lookup_row;
    wire                              rob_cache_rd_ready;
    wire                              rob_fill_valid;
    wire [MSHR_W-1:0]                 rob_fill_mshr;
    wire                              rob_fill_err;
    wire [LINE_BITS-1:0]              rob_fill_data;
    wire                              rob_cache_wr_ready;

    // Cache answers, the row cache to emp_rob and emp_sched
    wire                              cache_lookup_ready;
    wire                              cache_rd_valid;
    wire [DOMAIN_W-1:0]               cache_rd_domain;
    wire [LINE_ADDR_W-1:0]            cache_rd_laddr;
    wire [LINE_ID_W-1:0]              cache_rd_line;
    wire [LINE_ID_W-1:0]              cache_rd_row;
    wire                              cache_rd_fill;
    wire [MSHR_W-1:0]                 cache_rd_mshr;
    wire                              cache_wr_valid;
    wire [LINE_ID_W-1:0]              cache_wr_line;
    wire [LINE_ID_W-1:0]              cache_wr_row;
    wire                              cache_wr_err;
    wire [LINE_BITS-1:0]              cache_wr_data;
    wire                              cache_tag_free_valid;
    wire [DOMAIN_W-1:0]               cache_tag_free_domain;
    wire                              cache_inval_ready;
    wire                              cache_inval_done;

    // Bag starts, emp_rob to emp_wr
    wire                              rob_bag_valid;
    wire [DOMAIN_W-1:0]               rob_bag_domain;
    wire [JSLOT_W-1:0]                rob_bag_jslot;
    wire [DIM_W-1:0]                  rob_bag_dim;

    // FP32 chunks, emp_deq to emp_red
    wire                              deq_chunk_valid;
    wire                              red_chunk_ready;
    wire [CHUNK_W-1:0]                deq_chunk_data;
    wire [RM_W-1:0]                   deq_chunk_meta;
    wire [CHUNK_ID_W-1:0]             deq_chunk_index;
    wire                              deq_chunk_last;

    // Finished vectors and job markers, emp_red to emp_wr
    wire                              red_out_valid;
    wire                              wr_out_ready;
    wire [FIN_W-1:0]                  red_out_data;
    wire [FIN_GROUP_W-1:0]            red_out_group;
    wire                              red_out_last;
    wire [RM_W-1:0]                   red_out_meta;

    // Completions, emp_wr to emp_regs and emp_dfetch
    wire                              wr_cpl_valid;
    wire [JSLOT_W-1:0]                wr_cpl_jslot;
    wire [CODE_W-1:0]                 wr_cpl_code;
    wire [COOKIE_W-1:0]               wr_cpl_cookie;
    wire [DETAIL_W-1:0]               wr_cpl_detail;

    // Output room per domain, emp_wr to emp_rob
    wire [NUM_DOMAINS-1:0]            wr_d_room;

    // Update rows: write room per queue and row releases, emp_wr and emp_rob
    wire [NUM_QUEUES-1:0]             wr_q_uroom;
    wire                              rob_urow_valid;
    wire [JSLOT_W-1:0]                rob_urow_jslot;

    // Update chunks, emp_deq to emp_upd (payload shared with deq_chunk_*)
    wire                              deq_uchunk_valid;
    wire                              upd_chunk_ready;
    wire [FP_W-1:0]                   deq_chunk_state;

    // Updated rows and job markers, emp_upd to emp_wr
    wire                              upd_out_valid;
    wire                              wr_upd_ready;
    wire [LINE_BITS-1:0]              upd_out_data;
    wire [RM_W-1:0]                   upd_out_meta;
    wire [UPD_GROUP_W-1:0]            upd_out_index;
    wire                              upd_out_last;
    wire [FP_W-1:0]                   upd_out_state;

    // Update table entries freed, emp_wr and emp_rob to emp_sched
    wire                              wr_ent_free_valid;
    wire [ENT_W-1:0]                  wr_ent_free_idx;
    wire                              rob_ent_free_valid;
    wire [ENT_W-1:0]                  rob_ent_free_idx;

    // Reset release
    emp_rst_sync u_rst_sync (
        .clk        (clk),
        .rst_in_n   (rst_n),
        .rst_out_n  (rst_sync_n),
        .rst_ready_n(apb_rst_n)
    );

    emp_regs u_regs (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .apb_rst_n           (apb_rst_n),
        .apb_psel            (apb_psel),
        .apb_penable         (apb_penable),
        .apb_pwrite          (apb_pwrite),
        .apb_paddr           (apb_paddr),
        .apb_pwdata          (apb_pwdata),
        .apb_pstrb           (apb_pstrb),
        .apb_pprot           (apb_pprot),
        .apb_prdata          (apb_prdata),
        .apb_pready          (apb_pready),
        .apb_pslverr         (apb_pslverr),
        .regs_q_ring_base    (regs_q_ring_base),
        .regs_q_cpl_base     (regs_q_cpl_base),
        .regs_q_log2size     (regs_q_log2size),
        .regs_q_domain       (regs_q_domain),
        .regs_q_oob_fault    (regs_q_oob_fault),
        .regs_q_enable       (regs_q_enable),
        .regs_q_tail         (regs_q_tail),
        .regs_q_abort        (regs_q_abort),
        .regs_d_weight       (regs_d_weight),
        .regs_d_tag_rsv      (regs_d_tag_rsv),
        .regs_d_tag_max      (regs_d_tag_max),
        .regs_d_line_rsv     (regs_d_line_rsv),
        .regs_d_line_max     (regs_d_line_max),
        .regs_d_way_mask     (regs_d_way_mask),
        .regs_w_base         (regs_w_base),
        .regs_w_size         (regs_w_size),
        .regs_s_base         (regs_s_base),
        .regs_s_rows         (regs_s_rows),
        .regs_s_stride       (regs_s_stride),
        .regs_s_dim          (regs_s_dim),
        .regs_s_fmt          (regs_s_fmt),
        .regs_s_cacheable    (regs_s_cacheable),
        .regs_s_valid        (regs_s_valid),
        .regs_inval_valid    (regs_inval_valid),
        .cache_inval_ready   (cache_inval_ready),
        .regs_inval_slot     (regs_inval_slot),
        .regs_inval_first    (regs_inval_first),
        .regs_inval_last     (regs_inval_last),
        .cache_inval_done    (cache_inval_done),
        .regs_s_inval_pending(regs_s_inval_pending),
        .dfetch_q_head       (dfetch_q_head),
        .dfetch_q_busy       (dfetch_q_busy),
        .abort_q_stop        (abort_q_stop),
        .abort_q_done        (abort_q_done),
        .wr_cpl_valid        (wr_cpl_valid),
        .wr_cpl_jslot        (wr_cpl_jslot),
        .wr_cpl_code         (wr_cpl_code),
        .wr_cpl_cookie       (wr_cpl_cookie),
        .wr_cpl_detail       (wr_cpl_detail),
        .irq                 (irq),
        .regs_s_update       (regs_s_update),
        .regs_s_state        (regs_s_state),
        .regs_d_ent_rsv      (regs_d_ent_rsv),
        .regs_d_ent_max      (regs_d_ent_max)
    );

    emp_abort #(
        .NUM_QUEUES(NUM_QUEUES)
    ) u_abort (
        .clk          (clk),
        .rst_n        (rst_sync_n),
        .regs_q_abort (regs_q_abort),
        .dfetch_q_busy(dfetch_q_busy),
        .abort_q_stop (abort_q_stop),
        .abort_q_done (abort_q_done)
    );

    emp_dfetch u_dfetch (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .regs_q_ring_base      (regs_q_ring_base),
        .regs_q_cpl_base       (regs_q_cpl_base),
        .regs_q_log2size       (regs_q_log2size),
        .regs_q_domain         (regs_q_domain),
        .regs_q_oob_fault      (regs_q_oob_fault),
        .regs_q_enable         (regs_q_enable),
        .regs_q_tail           (regs_q_tail),
        .regs_w_base           (regs_w_base),
        .regs_w_size           (regs_w_size),
        .regs_s_base           (regs_s_base),
        .regs_s_rows           (regs_s_rows),
        .regs_s_stride         (regs_s_stride),
        .regs_s_dim            (regs_s_dim),
        .regs_s_fmt            (regs_s_fmt),
        .regs_s_cacheable      (regs_s_cacheable),
        .regs_s_valid          (regs_s_valid),
        .abort_q_stop          (abort_q_stop),
        .dfetch_q_head         (dfetch_q_head),
        .dfetch_q_busy         (dfetch_q_busy),
        .dfetch_rd_valid       (dfetch_rd_valid),
        .sched_dfetch_rd_ready (sched_dfetch_rd_ready),
        .dfetch_rd_queue       (dfetch_rd_queue),
        .dfetch_rd_domain      (dfetch_rd_domain),
        .dfetch_rd_addr        (dfetch_rd_addr),
        .dfetch_rd_dslot       (dfetch_rd_dslot),
        .sched_dfetch_room     (sched_dfetch_room),
        .rdq_r_data            (rdq_r_data),
        .rdq_r_err             (rdq_r_err),
        .rdq_desc_valid        (rdq_desc_valid),
        .rdq_desc_dslot        (rdq_desc_dslot),
        .dfetch_job_valid      (dfetch_job_valid),
        .idx_job_ready         (idx_job_ready),
        .dfetch_job_jslot      (dfetch_job_jslot),
        .dfetch_job_domain     (dfetch_job_domain),
        .dfetch_job_slot       (dfetch_job_slot),
        .dfetch_job_cacheable  (dfetch_job_cacheable),
        .dfetch_job_code       (dfetch_job_code),
        .dfetch_job_detail     (dfetch_job_detail),
        .dfetch_job_row_base   (dfetch_job_row_base),
        .dfetch_job_rows       (dfetch_job_rows),
        .dfetch_job_stride     (dfetch_job_stride),
        .dfetch_job_dim        (dfetch_job_dim),
        .dfetch_job_fmt        (dfetch_job_fmt),
        .dfetch_job_mode       (dfetch_job_mode),
        .dfetch_job_idx64      (dfetch_job_idx64),
        .dfetch_job_off64      (dfetch_job_off64),
        .dfetch_job_oob_fault  (dfetch_job_oob_fault),
        .dfetch_job_num_bags   (dfetch_job_num_bags),
        .dfetch_job_num_indices(dfetch_job_num_indices),
        .dfetch_job_index_addr (dfetch_job_index_addr),
        .dfetch_job_offset_addr(dfetch_job_offset_addr),
        .dfetch_job_weight_addr(dfetch_job_weight_addr),
        .dfetch_job_out_addr   (dfetch_job_out_addr),
        .dfetch_job_out_bf16   (dfetch_job_out_bf16),
        .dfetch_job_cookie     (dfetch_job_cookie),
        .dfetch_job_cpl_addr   (dfetch_job_cpl_addr),
        .dfetch_job_phase      (dfetch_job_phase),
        .wr_cpl_valid          (wr_cpl_valid),
        .wr_cpl_jslot          (wr_cpl_jslot),
        .dfetch_job_update     (dfetch_job_update),
        .dfetch_job_adagrad    (dfetch_job_adagrad),
        .dfetch_job_lr         (dfetch_job_lr),
        .dfetch_job_eps        (dfetch_job_eps),
        .regs_s_update         (regs_s_update),
        .regs_s_state          (regs_s_state)
    );

    emp_sched u_sched (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .regs_q_domain        (regs_q_domain),
        .regs_d_weight        (regs_d_weight),
        .regs_d_tag_rsv       (regs_d_tag_rsv),
        .regs_d_tag_max       (regs_d_tag_max),
        .regs_d_line_rsv      (regs_d_line_rsv),
        .regs_d_line_max      (regs_d_line_max),
        .dfetch_rd_valid      (dfetch_rd_valid),
        .sched_dfetch_rd_ready(sched_dfetch_rd_ready),
        .dfetch_rd_queue      (dfetch_rd_queue),
        .dfetch_rd_domain     (dfetch_rd_domain),
        .dfetch_rd_addr       (dfetch_rd_addr),
        .dfetch_rd_dslot      (dfetch_rd_dslot),
        .sched_dfetch_room    (sched_dfetch_room),
        .idx_rd_valid         (idx_rd_valid),
        .sched_idx_rd_ready   (sched_idx_rd_ready),
        .idx_rd_queue         (idx_rd_queue),
        .idx_rd_domain        (idx_rd_domain),
        .idx_rd_addr          (idx_rd_addr),
        .idx_rd_beats         (idx_rd_beats),
        .idx_rd_sline         (idx_rd_sline),
        .sched_idx_room       (sched_idx_room),
        .idx_row_valid        (idx_row_valid),
        .idx_row_meta         (idx_row_meta),
        .idx_row_addr         (idx_row_addr),
        .idx_row_split        (idx_row_split),
        .sched_row_pop        (sched_row_pop),
        .sched_ctl_valid      (sched_ctl_valid),
        .rdq_ctl_ready        (rdq_ctl_ready),
        .sched_ctl_domain     (sched_ctl_domain),
        .sched_ctl_addr       (sched_ctl_addr),
        .sched_ctl_beats      (sched_ctl_beats),
        .sched_ctl_dest       (sched_ctl_dest),
        .sched_ctl_dest_id    (sched_ctl_dest_id),
        .sched_row_valid      (sched_row_valid),
        .rob_row_ready        (rob_row_ready),
        .sched_row_meta       (sched_row_meta),
        .sched_row_addr       (sched_row_addr),
        .sched_row_split      (sched_row_split),
        .rdq_tag_free_valid   (rdq_tag_free_valid),
        .rdq_tag_free_domain  (rdq_tag_free_domain),
        .cache_tag_free_valid (cache_tag_free_valid),
        .cache_tag_free_domain(cache_tag_free_domain),
        .rob_line_free_valid  (rob_line_free_valid),
        .rob_line_free_domain (rob_line_free_domain),
        .regs_d_ent_rsv       (regs_d_ent_rsv),
        .regs_d_ent_max       (regs_d_ent_max),
        .wr_ent_free_valid    (wr_ent_free_valid),
        .wr_ent_free_idx      (wr_ent_free_idx),
        .rob_ent_free_valid   (rob_ent_free_valid),
        .rob_ent_free_idx     (rob_ent_free_idx)
    );

    emp_idx u_idx (
        .clk                   (clk),
        .rst_n                 (rst_sync_n),
        .dfetch_job_valid      (dfetch_job_valid),
        .idx_job_ready         (idx_job_ready),
        .dfetch_job_jslot      (dfetch_job_jslot),
        .dfetch_job_domain     (dfetch_job_domain),
        .dfetch_job_slot       (dfetch_job_slot),
        .dfetch_job_cacheable  (dfetch_job_cacheable),
        .dfetch_job_code       (dfetch_job_code),
        .dfetch_job_detail     (dfetch_job_detail),
        .dfetch_job_row_base   (dfetch_job_row_base),
        .dfetch_job_rows       (dfetch_job_rows),
        .dfetch_job_stride     (dfetch_job_stride),
        .dfetch_job_dim        (dfetch_job_dim),
        .dfetch_job_fmt        (dfetch_job_fmt),
        .dfetch_job_mode       (dfetch_job_mode),
        .dfetch_job_idx64      (dfetch_job_idx64),
        .dfetch_job_off64      (dfetch_job_off64),
        .dfetch_job_oob_fault  (dfetch_job_oob_fault),
        .dfetch_job_num_bags   (dfetch_job_num_bags),
        .dfetch_job_num_indices(dfetch_job_num_indices),
        .dfetch_job_index_addr (dfetch_job_index_addr),
        .dfetch_job_offset_addr(dfetch_job_offset_addr),
        .dfetch_job_weight_addr(dfetch_job_weight_addr),
        .abort_q_stop          (abort_q_stop),
        .rob_stop_valid        (rob_stop_valid),
        .rob_stop_jslot        (rob_stop_jslot),
        .sched_idx_room        (sched_idx_room),
        .idx_rd_valid          (idx_rd_valid),
        .sched_idx_rd_ready    (sched_idx_rd_ready),
        .idx_rd_queue          (idx_rd_queue),
        .idx_rd_domain         (idx_rd_domain),
        .idx_rd_addr           (idx_rd_addr),
        .idx_rd_beats          (idx_rd_beats),
        .idx_rd_sline          (idx_rd_sline),
        .rdq_r_data            (rdq_r_data),
        .rdq_r_err             (rdq_r_err),
        .rdq_stage_valid       (rdq_stage_valid),
        .rdq_stage_line        (rdq_stage_line),
        .idx_row_valid         (idx_row_valid),
        .idx_row_meta          (idx_row_meta),
        .idx_row_addr          (idx_row_addr),
        .idx_row_split         (idx_row_split),
        .sched_row_pop         (sched_row_pop),
        .dfetch_job_update     (dfetch_job_update),
        .dfetch_job_adagrad    (dfetch_job_adagrad),
        .dfetch_job_out_addr   (dfetch_job_out_addr)
    );

    emp_rdq u_rdq (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .sched_ctl_valid    (sched_ctl_valid),
        .rdq_ctl_ready      (rdq_ctl_ready),
        .sched_ctl_domain   (sched_ctl_domain),
        .sched_ctl_addr     (sched_ctl_addr),
        .sched_ctl_beats    (sched_ctl_beats),
        .sched_ctl_dest     (sched_ctl_dest),
        .sched_ctl_dest_id  (sched_ctl_dest_id),
        .rob_burst_valid    (rob_burst_valid),
        .rdq_burst_ready    (rdq_burst_ready),
        .rob_burst_domain   (rob_burst_domain),
        .rob_burst_addr     (rob_burst_addr),
        .rob_burst_beats    (rob_burst_beats),
        .rdq_burst_tag      (rdq_burst_tag),
        .axi_arid           (axi_arid),
        .axi_araddr         (axi_araddr),
        .axi_arlen          (axi_arlen),
        .axi_arsize         (axi_arsize),
        .axi_arburst        (axi_arburst),
        .axi_arlock         (axi_arlock),
        .axi_arcache        (axi_arcache),
        .axi_arprot         (axi_arprot),
        .axi_arvalid        (axi_arvalid),
        .axi_arready        (axi_arready),
        .axi_rid            (axi_rid),
        .axi_rdata          (axi_rdata),
        .axi_rresp          (axi_rresp),
        .axi_rlast          (axi_rlast),
        .axi_rvalid         (axi_rvalid),
        .axi_rready         (axi_rready),
        .rdq_r_data         (rdq_r_data),
        .rdq_r_err          (rdq_r_err),
        .rdq_desc_valid     (rdq_desc_valid),
        .rdq_desc_dslot     (rdq_desc_dslot),
        .rdq_stage_valid    (rdq_stage_valid),
        .rdq_stage_line     (rdq_stage_line),
        .rdq_rob_valid      (rdq_rob_valid),
        .rdq_rob_tag        (rdq_rob_tag),
        .rdq_rob_last       (rdq_rob_last),
        .rdq_tag_free_valid (rdq_tag_free_valid),
        .rdq_tag_free_domain(rdq_tag_free_domain)
    );

    emp_rob u_rob (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .sched_row_valid     (sched_row_valid),
        .rob_row_ready       (rob_row_ready),
        .sched_row_meta      (sched_row_meta),
        .sched_row_addr      (sched_row_addr),
        .sched_row_split     (sched_row_split),
        .rob_burst_valid     (rob_burst_valid),
        .rdq_burst_ready     (rdq_burst_ready),
        .rob_burst_domain    (rob_burst_domain),
        .rob_burst_addr      (rob_burst_addr),
        .rob_burst_beats     (rob_burst_beats),
        .rdq_burst_tag       (rdq_burst_tag),
        .rdq_r_data          (rdq_r_data),
        .rdq_r_err           (rdq_r_err),
        .rdq_rob_valid       (rdq_rob_valid),
        .rdq_rob_tag         (rdq_rob_tag),
        .rdq_rob_last        (rdq_rob_last),
        .rob_lookup_valid    (rob_lookup_valid),
        .cache_lookup_ready  (cache_lookup_ready),
        .rob_lookup_domain   (rob_lookup_domain),
        .rob_lookup_jslot    (rob_lookup_jslot),
        .rob_lookup_slot     (rob_lookup_slot),
        .rob_lookup_laddr    (rob_lookup_laddr),
        .rob_lookup_line     (rob_lookup_line),
        .rob_lookup_row      (rob_lookup_row),
        .cache_rd_valid      (cache_rd_valid),
        .rob_cache_rd_ready  (rob_cache_rd_ready),
        .cache_rd_domain     (cache_rd_domain),
        .cache_rd_laddr      (cache_rd_laddr),
        .cache_rd_line       (cache_rd_line),
        .cache_rd_row        (cache_rd_row),
        .cache_rd_fill       (cache_rd_fill),
        .cache_rd_mshr       (cache_rd_mshr),
        .rob_fill_valid      (rob_fill_valid),
        .rob_fill_mshr       (rob_fill_mshr),
        .rob_fill_err        (rob_fill_err),
        .rob_fill_data       (rob_fill_data),
        .cache_wr_valid      (cache_wr_valid),
        .rob_cache_wr_ready  (rob_cache_wr_ready),
        .cache_wr_line       (cache_wr_line),
        .cache_wr_row        (cache_wr_row),
        .cache_wr_err        (cache_wr_err),
        .cache_wr_data       (cache_wr_data),
        .rob_line_free_valid (rob_line_free_valid),
        .rob_line_free_domain(rob_line_free_domain),
        .rob_stop_valid      (rob_stop_valid),
        .rob_stop_jslot      (rob_stop_jslot),
        .rob_bag_valid       (rob_bag_valid),
        .rob_bag_domain      (rob_bag_domain),
        .rob_bag_jslot       (rob_bag_jslot),
        .rob_bag_dim         (rob_bag_dim),
        .wr_d_room           (wr_d_room),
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

    emp_cache u_cache (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .regs_d_way_mask      (regs_d_way_mask),
        .regs_inval_valid     (regs_inval_valid),
        .cache_inval_ready    (cache_inval_ready),
        .regs_inval_slot      (regs_inval_slot),
        .regs_inval_first     (regs_inval_first),
        .regs_inval_last      (regs_inval_last),
        .cache_inval_done     (cache_inval_done),
        .regs_s_inval_pending (regs_s_inval_pending),
        .rob_lookup_valid     (rob_lookup_valid),
        .cache_lookup_ready   (cache_lookup_ready),
        .rob_lookup_domain    (rob_lookup_domain),
        .rob_lookup_jslot     (rob_lookup_jslot),
        .rob_lookup_slot      (rob_lookup_slot),
        .rob_lookup_laddr     (rob_lookup_laddr),
        .rob_lookup_line      (rob_lookup_line),
        .rob_lookup_row       (rob_lookup_row),
        .cache_rd_valid       (cache_rd_valid),
        .rob_cache_rd_ready   (rob_cache_rd_ready),
        .cache_rd_domain      (cache_rd_domain),
        .cache_rd_laddr       (cache_rd_laddr),
        .cache_rd_line        (cache_rd_line),
        .cache_rd_row         (cache_rd_row),
        .cache_rd_fill        (cache_rd_fill),
        .cache_rd_mshr        (cache_rd_mshr),
        .rob_fill_valid       (rob_fill_valid),
        .rob_fill_mshr        (rob_fill_mshr),
        .rob_fill_err         (rob_fill_err),
        .rob_fill_data        (rob_fill_data),
        .cache_wr_valid       (cache_wr_valid),
        .rob_cache_wr_ready   (rob_cache_wr_ready),
        .cache_wr_line        (cache_wr_line),
        .cache_wr_row         (cache_wr_row),
        .cache_wr_err         (cache_wr_err),
        .cache_wr_data        (cache_wr_data),
        .cache_tag_free_valid (cache_tag_free_valid),
        .cache_tag_free_domain(cache_tag_free_domain)
    );

    emp_deq u_deq (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .rob_line_valid  (rob_line_valid),
        .deq_line_ready  (deq_line_ready),
        .rob_line_data   (rob_line_data),
        .rob_line_meta   (rob_line_meta),
        .rob_line_first  (rob_line_first),
        .rob_line_last   (rob_line_last),
        .rob_line_sb     (rob_line_sb),
        .deq_chunk_valid (deq_chunk_valid),
        .red_chunk_ready (red_chunk_ready),
        .deq_chunk_data  (deq_chunk_data),
        .deq_chunk_meta  (deq_chunk_meta),
        .deq_chunk_index (deq_chunk_index),
        .deq_chunk_last  (deq_chunk_last),
        .deq_uchunk_valid(deq_uchunk_valid),
        .upd_chunk_ready (upd_chunk_ready),
        .deq_chunk_state (deq_chunk_state)
    );

    emp_upd u_upd (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .dfetch_job_valid(dfetch_job_valid),
        .idx_job_ready   (idx_job_ready),
        .dfetch_job_jslot(dfetch_job_jslot),
        .dfetch_job_lr   (dfetch_job_lr),
        .dfetch_job_eps  (dfetch_job_eps),
        .deq_uchunk_valid(deq_uchunk_valid),
        .upd_chunk_ready (upd_chunk_ready),
        .deq_chunk_data  (deq_chunk_data),
        .deq_chunk_meta  (deq_chunk_meta),
        .deq_chunk_index (deq_chunk_index),
        .deq_chunk_last  (deq_chunk_last),
        .deq_chunk_state (deq_chunk_state),
        .upd_out_valid   (upd_out_valid),
        .wr_upd_ready    (wr_upd_ready),
        .upd_out_data    (upd_out_data),
        .upd_out_meta    (upd_out_meta),
        .upd_out_index   (upd_out_index),
        .upd_out_last    (upd_out_last),
        .upd_out_state   (upd_out_state)
    );

    emp_red u_red (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .deq_chunk_valid(deq_chunk_valid),
        .red_chunk_ready(red_chunk_ready),
        .deq_chunk_data (deq_chunk_data),
        .deq_chunk_meta (deq_chunk_meta),
        .deq_chunk_index(deq_chunk_index),
        .deq_chunk_last (deq_chunk_last),
        .red_out_valid  (red_out_valid),
        .wr_out_ready   (wr_out_ready),
        .red_out_data   (red_out_data),
        .red_out_group  (red_out_group),
        .red_out_last   (red_out_last),
        .red_out_meta   (red_out_meta)
    );

    emp_wr u_wr (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .dfetch_job_valid   (dfetch_job_valid),
        .idx_job_ready      (idx_job_ready),
        .dfetch_job_jslot   (dfetch_job_jslot),
        .dfetch_job_dim     (dfetch_job_dim),
        .dfetch_job_num_bags(dfetch_job_num_bags),
        .dfetch_job_out_addr(dfetch_job_out_addr),
        .dfetch_job_out_bf16(dfetch_job_out_bf16),
        .dfetch_job_cookie  (dfetch_job_cookie),
        .dfetch_job_cpl_addr(dfetch_job_cpl_addr),
        .dfetch_job_phase   (dfetch_job_phase),
        .rob_bag_valid      (rob_bag_valid),
        .rob_bag_domain     (rob_bag_domain),
        .rob_bag_jslot      (rob_bag_jslot),
        .rob_bag_dim        (rob_bag_dim),
        .wr_d_room          (wr_d_room),
        .red_out_valid      (red_out_valid),
        .wr_out_ready       (wr_out_ready),
        .red_out_data       (red_out_data),
        .red_out_group      (red_out_group),
        .red_out_last       (red_out_last),
        .red_out_meta       (red_out_meta),
        .axi_awid           (axi_awid),
        .axi_awaddr         (axi_awaddr),
        .axi_awlen          (axi_awlen),
        .axi_awsize         (axi_awsize),
        .axi_awburst        (axi_awburst),
        .axi_awlock         (axi_awlock),
        .axi_awcache        (axi_awcache),
        .axi_awprot         (axi_awprot),
        .axi_awvalid        (axi_awvalid),
        .axi_awready        (axi_awready),
        .axi_wdata          (axi_wdata),
        .axi_wstrb          (axi_wstrb),
        .axi_wlast          (axi_wlast),
        .axi_wvalid         (axi_wvalid),
        .axi_wready         (axi_wready),
        .axi_bid            (axi_bid),
        .axi_bresp          (axi_bresp),
        .axi_bvalid         (axi_bvalid),
        .axi_bready         (axi_bready),
        .wr_cpl_valid       (wr_cpl_valid),
        .wr_cpl_jslot       (wr_cpl_jslot),
        .wr_cpl_code        (wr_cpl_code),
        .wr_cpl_cookie      (wr_cpl_cookie),
        .wr_cpl_detail      (wr_cpl_detail),
        .dfetch_job_update  (dfetch_job_update),
        .upd_out_valid      (upd_out_valid),
        .wr_upd_ready       (wr_upd_ready),
        .upd_out_data       (upd_out_data),
        .upd_out_meta       (upd_out_meta),
        .upd_out_index      (upd_out_index),
        .upd_out_last       (upd_out_last),
        .upd_out_state      (upd_out_state),
        .wr_q_uroom         (wr_q_uroom),
        .rob_urow_valid     (rob_urow_valid),
        .rob_urow_jslot     (rob_urow_jslot),
        .wr_ent_free_valid  (wr_ent_free_valid),
        .wr_ent_free_idx    (wr_ent_free_idx)
    );

endmodule
