// Writer. Finished bags are rounded and packed per job slot into full 64-byte
// beats (emp_wr_pack), and updated rows into beats at their own address
// (emp_wr_rows). Both wait in their beat queues until their burst is issued on
// AXI (emp_wr_axi). emp_wr_jobs counts each job's open writes and writes its
// completion record once the job has ended and every earlier job of its queue
// has had its record issued. emp_wr_room and emp_wr_uroom tell emp_rob which
// domains may release more bags and which queues more update rows, so no
// burst ever waits for a B response.
module emp_wr (
    clk,
    rst_n,
    dfetch_job_valid,
    idx_job_ready,
    dfetch_job_jslot,
    dfetch_job_dim,
    dfetch_job_num_bags,
    dfetch_job_out_addr,
    dfetch_job_out_bf16,
    dfetch_job_cookie,
    dfetch_job_cpl_addr,
    dfetch_job_phase,
    rob_bag_valid,
    rob_bag_domain,
    rob_bag_jslot,
    rob_bag_dim,
    wr_d_room,
    red_out_valid,
    wr_out_ready,
    red_out_data,
    red_out_group,
    red_out_last,
    red_out_meta,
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
    wr_cpl_valid,
    wr_cpl_jslot,
    wr_cpl_code,
    wr_cpl_cookie,
    wr_cpl_detail,
    dfetch_job_update,
    upd_out_valid,
    wr_upd_ready,
    upd_out_data,
    upd_out_meta,
    upd_out_index,
    upd_out_last,
    upd_out_state,
    wr_q_uroom,
    rob_urow_valid,
    rob_urow_jslot,
    wr_ent_free_valid,
    wr_ent_free_idx
);

    `include "emp_defs.vh"

    // Update jobs
    input wire dfetch_job_update;
    input wire upd_out_valid;
    output wire wr_upd_ready;
    input wire [LINE_BITS-1:0] upd_out_data;
    input wire [RM_W-1:0] upd_out_meta;
    input wire [UPD_GROUP_W-1:0] upd_out_index;
    input wire upd_out_last;
    input wire [FP_W-1:0] upd_out_state;
    output wire [NUM_QUEUES-1:0] wr_q_uroom;
    input wire rob_urow_valid;
    input wire [JSLOT_W-1:0] rob_urow_jslot;
    output wire wr_ent_free_valid;
    output wire [ENT_W-1:0] wr_ent_free_idx;

    localparam QUARTERS = LINE_BYTES / OUT_ALIGN_BYTES;
    localparam QUARTER_BITS = 8 * OUT_ALIGN_BYTES;
    localparam OUT_ALIGN_W = 4;
    localparam BURST_LEN_W = 4;
    localparam BEATQ_W = LINE_BITS + QUARTERS;
    localparam BEATQ_DEPTH = 32;
    localparam BEATQ_PTR_W = 5;
    localparam WORDS = LINE_BYTES / 4;
    localparam ROW_LEN_W = 6;
    localparam ROW_BEATQ_W = LINE_BITS + WORDS;
    localparam ROW_BEATQ_DEPTH = 64;
    localparam ROW_BEATQ_PTR_W = 6;
    localparam BAG_ENTRIES = 20;
    localparam ROW_ENTRIES = 56;
    localparam TABLE_DEPTH = 76;
    localparam TABLE_PTR_W = 7;

    input wire clk;
    input wire rst_n;

    // Job broadcast
    input wire dfetch_job_valid;
    input wire idx_job_ready;
    input wire [JSLOT_W-1:0] dfetch_job_jslot;
    input wire [DIM_W-1:0] dfetch_job_dim;
    input wire [COUNT_W-1:0] dfetch_job_num_bags;
    input wire [ADDR_W-1:0] dfetch_job_out_addr;
    input wire dfetch_job_out_bf16;
    input wire [COOKIE_W-1:0] dfetch_job_cookie;
    input wire [ADDR_W-1:0] dfetch_job_cpl_addr;
    input wire dfetch_job_phase;

    // Bag starts released by emp_rob, and room per domain
    input wire rob_bag_valid;
    input wire [DOMAIN_W-1:0] rob_bag_domain;
    input wire [JSLOT_W-1:0] rob_bag_jslot;
    input wire [DIM_W-1:0] rob_bag_dim;
    output wire [NUM_DOMAINS-1:0] wr_d_room;

    // Finished groups from emp_red
    input wire red_out_valid;
    output wire wr_out_ready;
    input wire [FIN_W-1:0] red_out_data;
    input wire [FIN_GROUP_W-1:0] red_out_group;
    input wire red_out_last;
    input wire [RM_W-1:0] red_out_meta;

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
    output wire axi_bready;

    // Completions
    output wire wr_cpl_valid;
    output wire [JSLOT_W-1:0] wr_cpl_jslot;
    output wire [CODE_W-1:0] wr_cpl_code;
    output wire [COOKIE_W-1:0] wr_cpl_cookie;
    output wire [DETAIL_W-1:0] wr_cpl_detail;

    wire job_capture = dfetch_job_valid && idx_job_ready;

    // Every bag continues where the previous one of its job stopped, so the
    // packer needs no group number. The room takes each slot's dimension
    // from the job broadcast, which keeps a bag's charge and refund equal, and
    // the bound checker compares rob_bag_dim with it. Output addresses are
    // 16-byte aligned.
    wire unused_inputs = &{1'b0,
                           rob_bag_dim,
                           dfetch_job_out_addr[OUT_ALIGN_W-1:0],
                           red_out_group,
                           red_out_meta[RM_BAG_LSB-1:RM_DOMAIN_LSB],
                           red_out_meta[RM_CODE_LSB-1:RM_LEN_LSB],
                           red_out_meta[RM_W-1:RM_CACHE_BIT],
                           upd_out_meta[RM_BAG_LSB+BAG_W-1:RM_DOMAIN_LSB],
                           upd_out_meta[RM_DIM_LSB-1:RM_PART_LSB],
        upd_out_meta[RM_DIM_LSB+DIM_W-1:RM_DIM_LSB+4],
        upd_out_meta[RM_DIM_LSB+2:RM_DIM_LSB],
        rob_urow_jslot[JSEQ_W-1:0],
                           upd_out_meta[RM_NLINES_LSB+ROW_LINES_W-1:RM_MODE_LSB],
                           upd_out_meta[RM_UPD_BIT:RM_CACHE_BIT]};

    // Packer to beat queue, AXI side and job table
    wire                   beat_push;
    wire                   beat_space;
    wire [LINE_BITS-1:0]   beat_data;
    wire [QUARTERS-1:0]    beat_mask;
    wire                   burst_push;
    wire                   burst_space;
    wire [JSLOT_W-1:0]     burst_jslot;
    wire [LINE_ADDR_W-1:0] burst_line;
    wire [BURST_LEN_W-1:0] burst_len;
    wire                   burst_bag;
    wire                   bag_end_push;
    wire                   fault_push;
    wire                   fault_ready;
    wire [JSLOT_W-1:0]     fault_jslot;
    wire [CODE_W-1:0]      fault_code;
    wire [DETAIL_W-1:0]    fault_detail;
    wire [BAG_W-1:0]       fault_bag;
    wire                   end_push;
    wire [JSLOT_W-1:0]     end_jslot;

    emp_wr_pack u_pack (
        .clk           (clk),
        .rst_n         (rst_n),
        .cap_valid     (job_capture),
        .cap_jslot     (dfetch_job_jslot),
        .cap_out_qaddr (dfetch_job_out_addr[ADDR_W-1:OUT_ALIGN_W]),
        .cap_out_bf16  (dfetch_job_out_bf16),
        .red_out_valid (red_out_valid),
        .wr_out_ready  (wr_out_ready),
        .red_out_data  (red_out_data),
        .red_out_last  (red_out_last),
        .red_out_kind  (red_out_meta[RM_KIND_LSB+:KIND_W]),
        .red_out_jslot (red_out_meta[RM_JSLOT_LSB+:JSLOT_W]),
        .red_out_bag   (red_out_meta[RM_BAG_LSB+:BAG_W]),
        .red_out_code  (red_out_meta[RM_CODE_LSB+:CODE_W]),
        .red_out_detail(red_out_meta[RM_DETAIL_LSB+:DETAIL_W]),
        .beat_push     (beat_push),
        .beat_space    (beat_space),
        .beat_data     (beat_data),
        .beat_mask     (beat_mask),
        .burst_push    (burst_push),
        .burst_space   (burst_space),
        .burst_jslot   (burst_jslot),
        .burst_line    (burst_line),
        .burst_len     (burst_len),
        .burst_bag     (burst_bag),
        .bag_end_push  (bag_end_push),
        .fault_push    (fault_push),
        .fault_ready   (fault_ready),
        .fault_jslot   (fault_jslot),
        .fault_code    (fault_code),
        .fault_detail  (fault_detail),
        .fault_bag     (fault_bag),
        .end_push      (end_push),
        .end_jslot     (end_jslot)
    );

    // Beats waiting for W
    wire                   wbeat_valid;
    wire                   wbeat_ready;
    wire [BEATQ_W-1:0]     wbeat_entry;

    emp_wr_beatq #(
        .WIDTH(BEATQ_W),
        .DEPTH(BEATQ_DEPTH),
        .PTR_W(BEATQ_PTR_W)
    ) u_beatq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_push  (beat_push),
        .in_space (beat_space),
        .in_data  ({beat_mask, beat_data}),
        .out_valid(wbeat_valid),
        .out_ready(wbeat_ready),
        .out_data (wbeat_entry)
    );

    // Update rows
    wire                   rbeat_push;
    wire                   rbeat_space;
    wire [LINE_BITS-1:0]   rbeat_data;
    wire [WORDS-1:0]       rbeat_mask;
    wire                   row_push;
    wire                   row_space;
    wire [JSLOT_W-1:0]     row_jslot;
    wire [LINE_ADDR_W-1:0] row_line;
    wire [ROW_LEN_W-1:0]   row_len;
    wire [ENT_W-1:0]       row_ent;
    wire                   row_end;
    wire                   row_whole;
    wire                   row_fault_push;
    wire                   row_fault_ready;
    wire [JSLOT_W-1:0]     row_fault_jslot;
    wire [CODE_W-1:0]      row_fault_code;
    wire [DETAIL_W-1:0]    row_fault_detail;
    wire [IDX_ENTRY_W-1:0] row_fault_entry;
    wire                   row_end_push;
    wire [JSLOT_W-1:0]     row_end_jslot;
    wire [IDX_ENTRY_W-1:0] row_end_entry;

    emp_wr_rows u_rows (
        .clk          (clk),
        .rst_n        (rst_n),
        .upd_out_valid(upd_out_valid),
        .wr_upd_ready (wr_upd_ready),
        .upd_out_data (upd_out_data),
        .upd_out_meta (upd_out_meta),
        .upd_out_index(upd_out_index),
        .upd_out_last (upd_out_last),
        .upd_out_state(upd_out_state),
        .beat_push    (rbeat_push),
        .beat_space   (rbeat_space),
        .beat_data    (rbeat_data),
        .beat_mask    (rbeat_mask),
        .burst_push   (row_push),
        .burst_space  (row_space),
        .burst_jslot  (row_jslot),
        .burst_line   (row_line),
        .burst_len    (row_len),
        .burst_ent    (row_ent),
        .burst_row_end(row_end),
        .burst_whole  (row_whole),
        .fault_push   (row_fault_push),
        .fault_ready  (row_fault_ready),
        .fault_jslot  (row_fault_jslot),
        .fault_code   (row_fault_code),
        .fault_detail (row_fault_detail),
        .fault_entry  (row_fault_entry),
        .end_push     (row_end_push),
        .end_jslot    (row_end_jslot),
        .end_entry    (row_end_entry)
    );

    // Row beats waiting for W, deep enough for a whole row of 33 beats and
    // the start of the next
    wire                   rbeat_valid;
    wire                   rbeat_ready;
    wire [ROW_BEATQ_W-1:0] rbeat_entry;

    emp_wr_beatq #(
        .WIDTH(ROW_BEATQ_W),
        .DEPTH(ROW_BEATQ_DEPTH),
        .PTR_W(ROW_BEATQ_PTR_W)
    ) u_row_beatq (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_push  (rbeat_push),
        .in_space (rbeat_space),
        .in_data  ({rbeat_mask, rbeat_data}),
        .out_valid(rbeat_valid),
        .out_ready(rbeat_ready),
        .out_data (rbeat_entry)
    );

    // Completion records and write responses
    wire                    cpl_valid;
    wire                    cpl_ready;
    wire [JSLOT_W-1:0]      cpl_jslot;
    wire [ADDR_W-1:0]       cpl_addr;
    wire [QUARTER_BITS-1:0] cpl_data;
    wire                    rsp_valid;
    wire [JSLOT_W-1:0]      rsp_jslot;
    wire                    rsp_cpl;
    wire                    rsp_bag;
    wire                    rsp_err;
    wire [ADDR_W-1:0]       rsp_addr;
    wire                    rsp_row;
    wire                    rsp_row_end;
    wire [ENT_W-1:0]        rsp_ent;

    emp_wr_axi #(
        .TABLE_DEPTH(TABLE_DEPTH),
        .TABLE_PTR_W(TABLE_PTR_W)
    ) u_axi (
        .clk        (clk),
        .rst_n      (rst_n),
        .burst_push (burst_push),
        .burst_space(burst_space),
        .burst_jslot(burst_jslot),
        .burst_line (burst_line),
        .burst_len  (burst_len),
        .burst_bag  (burst_bag),
        .row_push   (row_push),
        .row_space  (row_space),
        .row_jslot  (row_jslot),
        .row_line   (row_line),
        .row_len    (row_len),
        .row_ent    (row_ent),
        .row_end    (row_end),
        .cpl_valid  (cpl_valid),
        .cpl_ready  (cpl_ready),
        .cpl_jslot  (cpl_jslot),
        .cpl_addr   (cpl_addr),
        .cpl_data   (cpl_data),
        .wbeat_valid(wbeat_valid),
        .wbeat_ready(wbeat_ready),
        .wbeat_data (wbeat_entry[LINE_BITS-1:0]),
        .wbeat_mask (wbeat_entry[BEATQ_W-1-:QUARTERS]),
        .rbeat_valid(rbeat_valid),
        .rbeat_ready(rbeat_ready),
        .rbeat_data (rbeat_entry[LINE_BITS-1:0]),
        .rbeat_mask (rbeat_entry[ROW_BEATQ_W-1-:WORDS]),
        .axi_awid   (axi_awid),
        .axi_awaddr (axi_awaddr),
        .axi_awlen  (axi_awlen),
        .axi_awsize (axi_awsize),
        .axi_awburst(axi_awburst),
        .axi_awlock (axi_awlock),
        .axi_awcache(axi_awcache),
        .axi_awprot (axi_awprot),
        .axi_awvalid(axi_awvalid),
        .axi_awready(axi_awready),
        .axi_wdata  (axi_wdata),
        .axi_wstrb  (axi_wstrb),
        .axi_wlast  (axi_wlast),
        .axi_wvalid (axi_wvalid),
        .axi_wready (axi_wready),
        .axi_bid    (axi_bid),
        .axi_bresp  (axi_bresp),
        .axi_bvalid (axi_bvalid),
        .axi_bready (axi_bready),
        .rsp_valid  (rsp_valid),
        .rsp_jslot  (rsp_jslot),
        .rsp_cpl    (rsp_cpl),
        .rsp_bag    (rsp_bag),
        .rsp_err    (rsp_err),
        .rsp_addr   (rsp_addr),
        .rsp_row    (rsp_row),
        .rsp_row_end(rsp_row_end),
        .rsp_ent    (rsp_ent)
    );

    // Output room per domain
    emp_wr_room #(
        .TABLE_DEPTH(BAG_ENTRIES)
    ) u_room (
        .clk           (clk),
        .rst_n         (rst_n),
        .cap_valid     (job_capture),
        .cap_jslot     (dfetch_job_jslot),
        .cap_dim       (dfetch_job_dim),
        .cap_bf16      (dfetch_job_out_bf16),
        .rob_bag_valid (rob_bag_valid),
        .rob_bag_domain(rob_bag_domain),
        .rob_bag_jslot (rob_bag_jslot),
        .pack_burst    (burst_push && burst_bag),
        .pack_bag_end  (bag_end_push),
        .pack_fault    (fault_push),
        .pack_end      (end_push),
        .pack_jslot    (burst_jslot),
        .rsp_bag       (rsp_valid && !rsp_cpl && rsp_bag),
        .rsp_queue     (rsp_jslot[JSLOT_W-1-:QUEUE_W]),
        .wr_d_room     (wr_d_room)
    );

    // Update row room per queue and entry frees
    emp_wr_uroom #(
        .ROW_ENTRIES(ROW_ENTRIES)
    ) u_uroom (
        .clk              (clk),
        .rst_n            (rst_n),
        .rob_urow_valid   (rob_urow_valid),
        .rob_urow_queue   (rob_urow_jslot[JSLOT_W-1-:QUEUE_W]),
        .push_whole       (row_push && row_whole),
        .push_queue       (row_jslot[JSLOT_W-1-:QUEUE_W]),
        .rsp_row          (rsp_row),
        .rsp_row_end      (rsp_row_end),
        .rsp_queue        (rsp_jslot[JSLOT_W-1-:QUEUE_W]),
        .rsp_ent          (rsp_ent),
        .wr_q_uroom       (wr_q_uroom),
        .wr_ent_free_valid(wr_ent_free_valid),
        .wr_ent_free_idx  (wr_ent_free_idx)
    );

    emp_wr_jobs u_jobs (
        .clk             (clk),
        .rst_n           (rst_n),
        .cap_valid       (job_capture),
        .cap_jslot       (dfetch_job_jslot),
        .cap_num_bags    (dfetch_job_num_bags),
        .cap_cookie      (dfetch_job_cookie),
        .cap_cpl_addr    (dfetch_job_cpl_addr),
        .cap_phase       (dfetch_job_phase),
        .cap_update      (dfetch_job_update),
        .burst_push      (burst_push),
        .burst_jslot     (burst_jslot),
        .end_push        (end_push),
        .end_jslot       (end_jslot),
        .fault_push      (fault_push),
        .fault_ready     (fault_ready),
        .fault_jslot     (fault_jslot),
        .fault_code      (fault_code),
        .fault_detail    (fault_detail),
        .fault_bag       (fault_bag),
        .row_push        (row_push),
        .row_jslot       (row_jslot),
        .row_end_push    (row_end_push),
        .row_end_jslot   (row_end_jslot),
        .row_end_entry   (row_end_entry),
        .row_fault_push  (row_fault_push),
        .row_fault_ready (row_fault_ready),
        .row_fault_jslot (row_fault_jslot),
        .row_fault_code  (row_fault_code),
        .row_fault_detail(row_fault_detail),
        .row_fault_entry (row_fault_entry),
        .rsp_valid       (rsp_valid),
        .rsp_jslot       (rsp_jslot),
        .rsp_cpl         (rsp_cpl),
        .rsp_err         (rsp_err),
        .rsp_addr        (rsp_addr),
        .cpl_valid       (cpl_valid),
        .cpl_ready       (cpl_ready),
        .cpl_jslot       (cpl_jslot),
        .cpl_addr        (cpl_addr),
        .cpl_data        (cpl_data),
        .wr_cpl_valid    (wr_cpl_valid),
        .wr_cpl_jslot    (wr_cpl_jslot),
        .wr_cpl_code     (wr_cpl_code),
        .wr_cpl_cookie   (wr_cpl_cookie),
        .wr_cpl_detail   (wr_cpl_detail)
    );

endmodule
