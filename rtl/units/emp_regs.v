// APB4 register block: configuration, doorbells, interrupts and the error log.
// emp_regs_apb decodes an access in its setup phase and captures the read
// data, the merged write value and the operands of the refusal rules. Here the
// access phase evaluates the rules against current queue and domain activity
// and commits. Every access completes in its first access cycle except a
// write to a slot register, which takes one wait state for the slot extent
// check.
module emp_regs (
    clk,
    rst_n,
    apb_rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    regs_q_ring_base,
    regs_q_cpl_base,
    regs_q_log2size,
    regs_q_domain,
    regs_q_oob_fault,
    regs_q_enable,
    regs_q_tail,
    regs_q_abort,
    regs_d_weight,
    regs_d_tag_rsv,
    regs_d_tag_max,
    regs_d_line_rsv,
    regs_d_line_max,
    regs_d_way_mask,
    regs_w_base,
    regs_w_size,
    regs_s_base,
    regs_s_rows,
    regs_s_stride,
    regs_s_dim,
    regs_s_fmt,
    regs_s_cacheable,
    regs_s_valid,
    regs_inval_valid,
    cache_inval_ready,
    regs_inval_slot,
    regs_inval_first,
    regs_inval_last,
    cache_inval_done,
    regs_s_inval_pending,
    dfetch_q_head,
    dfetch_q_busy,
    abort_q_stop,
    abort_q_done,
    wr_cpl_valid,
    wr_cpl_jslot,
    wr_cpl_code,
    wr_cpl_cookie,
    wr_cpl_detail,
    irq,
    regs_s_update,
    regs_s_state,
    regs_d_ent_rsv,
    regs_d_ent_max
);

    `include "emp_defs.vh"
    `include "emp_regmap.vh"

    // Update jobs
    output reg [NUM_SLOTS-1:0] regs_s_update;
    output reg [NUM_SLOTS-1:0] regs_s_state;
    output reg [NUM_DOMAINS*ENT_CNT_W-1:0] regs_d_ent_rsv;
    output reg [NUM_DOMAINS*ENT_CNT_W-1:0] regs_d_ent_max;
    `include "emp_regs_sel.vh"

    localparam STRB_W = APB_DATA_W / 8;
    localparam PROT_W = 3;
    localparam WAY_MASK_W = 4;
    localparam IRQ_W = 3;
    localparam CPL_COUNT_W = 32;
    localparam LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
    localparam OVERFLOW_W = 16;
    localparam LOG_ENTRY_W = CODE_W + QUEUE_W + COOKIE_W + DETAIL_W;
    localparam TAG_SUM_W = TAG_CNT_W + DOMAIN_W;
    localparam LINE_SUM_W = LINE_CNT_W + DOMAIN_W;
    localparam ENT_SUM_W = ENT_CNT_W + DOMAIN_W;
    localparam END_W = ADDR_W + 1;

    // Rule operands
    localparam BASE_ALIGN_W = LINE_OFS_W;
    localparam STRIDE_ALIGN_W = 2;
    localparam DIM_ALIGN_W = 3;
    localparam SHIFT_W = RING_LOG2_W + 1;
    localparam [SHIFT_W-1:0] DESC_SHIFT = LINE_OFS_W[SHIFT_W-1:0];
    localparam CPL_SHIFT_INT = $clog2(CPL_BYTES);
    localparam [SHIFT_W-1:0] CPL_SHIFT = CPL_SHIFT_INT[SHIFT_W-1:0];
    localparam [END_W-1:0] RING_END_RESET = {{(END_W - 1) {1'b0}}, 1'b1} << LINE_OFS_W;
    localparam [END_W-1:0] CPL_END_RESET = {{(END_W - 1) {1'b0}}, 1'b1} << CPL_SHIFT_INT;

    // A maximum must cover the largest single request, 33 lines and 33 tags,
    // and the reservations together leave one such request in the pool
    localparam [TAG_CNT_W-1:0] TAG_MAX_LOW = MAX_ROW_LINES;
    localparam [LINE_CNT_W-1:0] LINE_MAX_LOW = MAX_ROW_LINES;
    localparam [TAG_SUM_W-1:0] TAG_RSV_TOP = NUM_TAGS - MAX_ROW_LINES;
    localparam [LINE_SUM_W-1:0] LINE_RSV_TOP = ROB_LINES - MAX_ROW_LINES;
    localparam [TAG_CNT_W-1:0] TAG_TOP = NUM_TAGS;
    localparam [LINE_CNT_W-1:0] LINE_TOP = ROB_LINES;

    // Update table entries: a largest request of one entry
    localparam [ENT_CNT_W-1:0] ENT_MAX_LOW = 1;
    localparam [ENT_SUM_W-1:0] ENT_RSV_TOP = NUM_ENTS - 1;
    localparam [ENT_CNT_W-1:0] ENT_TOP = NUM_ENTS;
    localparam [DIM_W-1:0] DIM_LOW = MIN_DIM;
    localparam [DIM_W-1:0] DIM_TOP = MAX_DIM;

    // Slot extent
    localparam HALF_ROWS_W = ROWS_W / 2;
    localparam PART_W = HALF_ROWS_W + STRIDE_W;
    localparam EXTENT_W = ROWS_W + STRIDE_W + 2;
    localparam ROW_BYTES_W = DIM_W + 2;
    localparam [ROW_BYTES_W-1:0] INT8_TAIL_BYTES = 8;
    localparam [ROW_BYTES_W-1:0] STATE_WORD_BYTES = STATE_BYTES;
    localparam [EXTENT_W-1:0] EXTENT_TOP = {{(EXTENT_W - ADDR_W - 1) {1'b0}}, 1'b1, {ADDR_W{1'b0}}};

    input wire clk;
    input wire rst_n;
    input wire apb_rst_n;
    input wire apb_psel;
    input wire apb_penable;
    input wire apb_pwrite;
    input wire [APB_ADDR_W-1:0] apb_paddr;
    input wire [APB_DATA_W-1:0] apb_pwdata;
    input wire [STRB_W-1:0] apb_pstrb;
    input wire [PROT_W-1:0] apb_pprot;
    output wire [APB_DATA_W-1:0] apb_prdata;
    output wire apb_pready;
    output wire apb_pslverr;
    output reg [NUM_QUEUES*ADDR_W-1:0] regs_q_ring_base;
    output reg [NUM_QUEUES*ADDR_W-1:0] regs_q_cpl_base;
    output reg [NUM_QUEUES*RING_LOG2_W-1:0] regs_q_log2size;
    output reg [NUM_QUEUES*DOMAIN_W-1:0] regs_q_domain;
    output reg [NUM_QUEUES-1:0] regs_q_oob_fault;
    output reg [NUM_QUEUES-1:0] regs_q_enable;
    output reg [NUM_QUEUES*RING_PTR_W-1:0] regs_q_tail;
    output reg [NUM_QUEUES-1:0] regs_q_abort;
    output reg [NUM_DOMAINS*WEIGHT_W-1:0] regs_d_weight;
    output reg [NUM_DOMAINS*TAG_CNT_W-1:0] regs_d_tag_rsv;
    output reg [NUM_DOMAINS*TAG_CNT_W-1:0] regs_d_tag_max;
    output reg [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_rsv;
    output reg [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_max;
    output reg [NUM_DOMAINS*WAY_MASK_W-1:0] regs_d_way_mask;
    output reg [NUM_WINDOWS*ADDR_W-1:0] regs_w_base;
    output reg [NUM_WINDOWS*ADDR_W-1:0] regs_w_size;
    output reg [NUM_SLOTS*ADDR_W-1:0] regs_s_base;
    output reg [NUM_SLOTS*ROWS_W-1:0] regs_s_rows;
    output reg [NUM_SLOTS*STRIDE_W-1:0] regs_s_stride;
    output reg [NUM_SLOTS*DIM_W-1:0] regs_s_dim;
    output reg [NUM_SLOTS*FMT_W-1:0] regs_s_fmt;
    output reg [NUM_SLOTS-1:0] regs_s_cacheable;
    output reg [NUM_SLOTS-1:0] regs_s_valid;
    output wire regs_inval_valid;
    input wire cache_inval_ready;
    output reg [SLOT_ID_W-1:0] regs_inval_slot;
    output reg [LINE_ADDR_W-1:0] regs_inval_first;
    output reg [LINE_ADDR_W-1:0] regs_inval_last;
    input wire cache_inval_done;
    output reg [NUM_SLOTS-1:0] regs_s_inval_pending;
    input wire [NUM_QUEUES*RING_PTR_W-1:0] dfetch_q_head;
    input wire [NUM_QUEUES-1:0] dfetch_q_busy;
    input wire [NUM_QUEUES-1:0] abort_q_stop;
    input wire [NUM_QUEUES-1:0] abort_q_done;
    input wire wr_cpl_valid;
    input wire [JSLOT_W-1:0] wr_cpl_jslot;
    input wire [CODE_W-1:0] wr_cpl_code;
    input wire [COOKIE_W-1:0] wr_cpl_cookie;
    input wire [DETAIL_W-1:0] wr_cpl_detail;
    output reg [NUM_QUEUES-1:0] irq;

    integer i;
    integer j;

    // Status and counters
    reg  [NUM_QUEUES*IRQ_W-1:0]       irq_status;
    reg  [NUM_QUEUES*IRQ_W-1:0]       irq_enable;
    reg  [NUM_QUEUES*CPL_COUNT_W-1:0] cpl_count;

    // Error log
    wire                   log_head_valid;
    wire [LOG_ENTRY_W-1:0] log_head;
    wire [LOG_COUNT_W-1:0] log_count;
    wire [OVERFLOW_W-1:0]  log_overflow;

    // Queue and domain activity
    reg [NUM_QUEUES-1:0]  queue_aborting;
    reg [NUM_QUEUES-1:0]  queue_active;
    reg [NUM_DOMAINS-1:0] domain_active;

    always @* begin
        queue_aborting = abort_q_stop | regs_q_abort;
        queue_active   = regs_q_enable | dfetch_q_busy | queue_aborting;
        for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
            domain_active[i] = 1'b0;
            for (j = 0; j < NUM_QUEUES; j = j + 1) begin
                if (queue_active[j] && (regs_q_domain[j*DOMAIN_W+:DOMAIN_W] == i[DOMAIN_W-1:0])) begin
                    domain_active[i] = 1'b1;
                end
            end
        end
    end

    // Ends of rings and windows and the reservation totals, kept beside the
    // registers they derive from, so no refusal rule starts with an add
    reg  [NUM_QUEUES*END_W-1:0]  ring_end;
    reg  [NUM_QUEUES*END_W-1:0]  cpl_end;
    reg  [NUM_WINDOWS*END_W-1:0] win_end;
    reg  [TAG_SUM_W-1:0]         tag_rsv_total;
    reg  [LINE_SUM_W-1:0]        line_rsv_total;
    reg  [ENT_SUM_W-1:0]         ent_rsv_total;

    // ------------------------------------------------------------------
    // Setup phase

    wire                   access_s1;
    wire [SEL_W-1:0]       sel_s1;
    wire [NUM_DOMAINS-1:0] dom_hot_s1;
    wire [NUM_WINDOWS-1:0] win_hot_s1;
    wire [NUM_SLOTS-1:0]   slot_hot_s1;
    wire [NUM_QUEUES-1:0]  queue_hot_s1;
    wire                   write_s1;
    wire                   priv_s1;
    wire [APB_DATA_W-1:0]  read_s1;
    wire [APB_DATA_W-1:0]  merged_s1;
    wire [APB_DATA_W-1:0]  strobed_s1;
    wire [ADDR_W-1:0]      wide_new_s1;
    wire [ADDR_W-1:0]      win_base_new_s1;
    wire [ADDR_W-1:0]      win_size_new_s1;
    wire [ADDR_W-1:0]      ring_s1;
    wire [ADDR_W-1:0]      cpl_s1;
    wire [RING_LOG2_W-1:0] log2_s1;
    wire [2*ADDR_W-1:0]    qwin_base_s1;
    wire [ADDR_W-1:0]      slot_base_s1;
    wire [ROWS_W-1:0]      slot_rows_s1;
    wire [STRIDE_W-1:0]    slot_stride_s1;
    wire [APB_DATA_W-1:0]  slot_cfg_s1;
    wire [END_W-1:0]       ring_end_s1;
    wire [END_W-1:0]       cpl_end_s1;
    wire [2*END_W-1:0]     qwin_end_s1;
    wire [TAG_SUM_W-1:0]   tag_others_s1;
    wire [LINE_SUM_W-1:0]  line_others_s1;
    wire [ENT_SUM_W-1:0]   ent_others_s1;

    emp_regs_apb u_apb (
        .clk                 (clk),
        .apb_psel            (apb_psel),
        .apb_penable         (apb_penable),
        .apb_pwrite          (apb_pwrite),
        .apb_paddr           (apb_paddr),
        .apb_pwdata          (apb_pwdata),
        .apb_pstrb           (apb_pstrb),
        .apb_pprot           (apb_pprot),
        .regs_q_ring_base    (regs_q_ring_base),
        .regs_q_cpl_base     (regs_q_cpl_base),
        .regs_q_log2size     (regs_q_log2size),
        .regs_q_domain       (regs_q_domain),
        .regs_q_oob_fault    (regs_q_oob_fault),
        .regs_q_enable       (regs_q_enable),
        .regs_q_tail         (regs_q_tail),
        .regs_d_weight       (regs_d_weight),
        .regs_d_tag_rsv      (regs_d_tag_rsv),
        .regs_d_tag_max      (regs_d_tag_max),
        .regs_d_line_rsv     (regs_d_line_rsv),
        .regs_d_line_max     (regs_d_line_max),
        .regs_d_way_mask     (regs_d_way_mask),
        .regs_d_ent_rsv      (regs_d_ent_rsv),
        .regs_d_ent_max      (regs_d_ent_max),
        .regs_w_base         (regs_w_base),
        .regs_w_size         (regs_w_size),
        .regs_s_base         (regs_s_base),
        .regs_s_rows         (regs_s_rows),
        .regs_s_stride       (regs_s_stride),
        .regs_s_dim          (regs_s_dim),
        .regs_s_fmt          (regs_s_fmt),
        .regs_s_cacheable    (regs_s_cacheable),
        .regs_s_valid        (regs_s_valid),
        .regs_s_update       (regs_s_update),
        .regs_s_state        (regs_s_state),
        .dfetch_q_head       (dfetch_q_head),
        .dfetch_q_busy       (dfetch_q_busy),
        .queue_aborting      (queue_aborting),
        .irq                 (irq),
        .irq_status          (irq_status),
        .irq_enable          (irq_enable),
        .cpl_count           (cpl_count),
        .log_head_valid      (log_head_valid),
        .log_head            (log_head),
        .log_count           (log_count),
        .log_overflow        (log_overflow),
        .regs_s_inval_pending(regs_s_inval_pending),
        .ring_end            (ring_end),
        .cpl_end             (cpl_end),
        .win_end             (win_end),
        .tag_rsv_total       (tag_rsv_total),
        .line_rsv_total      (line_rsv_total),
        .ent_rsv_total       (ent_rsv_total),
        .access_s1           (access_s1),
        .sel_s1              (sel_s1),
        .dom_hot_s1          (dom_hot_s1),
        .win_hot_s1          (win_hot_s1),
        .slot_hot_s1         (slot_hot_s1),
        .queue_hot_s1        (queue_hot_s1),
        .write_s1            (write_s1),
        .priv_s1             (priv_s1),
        .read_s1             (read_s1),
        .merged_s1           (merged_s1),
        .strobed_s1          (strobed_s1),
        .wide_new_s1         (wide_new_s1),
        .win_base_new_s1     (win_base_new_s1),
        .win_size_new_s1     (win_size_new_s1),
        .ring_s1             (ring_s1),
        .cpl_s1              (cpl_s1),
        .log2_s1             (log2_s1),
        .qwin_base_s1        (qwin_base_s1),
        .slot_base_s1        (slot_base_s1),
        .slot_rows_s1        (slot_rows_s1),
        .slot_stride_s1      (slot_stride_s1),
        .slot_cfg_s1         (slot_cfg_s1),
        .ring_end_s1         (ring_end_s1),
        .cpl_end_s1          (cpl_end_s1),
        .qwin_end_s1         (qwin_end_s1),
        .tag_others_s1       (tag_others_s1),
        .line_others_s1      (line_others_s1),
        .ent_others_s1       (ent_others_s1)
    );

    // ------------------------------------------------------------------
    // Access phase: refusal rules

    // PREADY follows the synchronized reset rather than a flop, so an access
    // held through reset completes once reset ends. A slot register write is
    // held for one wait state while the slot extent product is formed, that
    // is in the first access cycle after its setup cycle. It waits whether or
    // not the slot is VALID, so the timing follows from the address alone.
    wire slot_sel    = (sel_s1 == SEL_SLOT_BASE_LO) || (sel_s1 == SEL_SLOT_BASE_HI) || (sel_s1 == SEL_SLOT_ROWS) ||
                       (sel_s1 == SEL_SLOT_STRIDE) || (sel_s1 == SEL_SLOT_CFG);
    wire slot_first  = apb_psel && apb_penable && !access_s1 && write_s1 && slot_sel;
    wire access      = apb_psel && apb_penable && !slot_first;

    assign apb_pready = apb_rst_n && !slot_first;
    assign apb_prdata = read_s1;

    reg  cls_domain_frozen;
    reg  cls_queue_frozen;
    reg  cls_unpriv;
    reg  cls_read_only;

    always @* begin
        cls_domain_frozen = 1'b0;
        cls_queue_frozen  = 1'b0;
        cls_unpriv        = 1'b0;
        cls_read_only     = 1'b0;
        case (sel_s1)
            SEL_TAG_RSV, SEL_TAG_MAX, SEL_LINE_RSV, SEL_LINE_MAX, SEL_WAY_MASK, SEL_ENT_RSV, SEL_ENT_MAX,
            SEL_WIN_BASE_LO, SEL_WIN_BASE_HI, SEL_WIN_SIZE_LO, SEL_WIN_SIZE_HI,
            SEL_SLOT_BASE_LO, SEL_SLOT_BASE_HI, SEL_SLOT_ROWS, SEL_SLOT_STRIDE, SEL_SLOT_CFG:
                cls_domain_frozen = 1'b1;
            SEL_RING_LO, SEL_RING_HI, SEL_CPL_LO, SEL_CPL_HI, SEL_QCFG:
                cls_queue_frozen = 1'b1;
            SEL_TAIL, SEL_IRQ_STATUS, SEL_IRQ_ENABLE, SEL_LOG_CTRL:
                cls_unpriv = 1'b1;
            SEL_ID, SEL_IRQ_PENDING, SEL_LOG_STATUS, SEL_LOG_INFO, SEL_LOG_COOKIE_LO,
            SEL_LOG_COOKIE_HI, SEL_LOG_DETAIL_LO, SEL_LOG_DETAIL_HI, SEL_QSTATUS,
            SEL_HEAD, SEL_CPL_COUNT:
                cls_read_only = 1'b1;
            default: ;
        endcase
    end

    // Quotas
    wire [TAG_CNT_W-1:0]  new_tag   = merged_s1[TAG_CNT_W-1:0];
    wire [LINE_CNT_W-1:0] new_line  = merged_s1[LINE_CNT_W-1:0];
    wire [ENT_CNT_W-1:0]  new_ent   = merged_s1[ENT_CNT_W-1:0];
    reg  [TAG_CNT_W-1:0]  cur_tag_rsv;
    reg  [TAG_CNT_W-1:0]  cur_tag_max;
    reg  [LINE_CNT_W-1:0] cur_line_rsv;
    reg  [LINE_CNT_W-1:0] cur_line_max;
    reg  [ENT_CNT_W-1:0]  cur_ent_rsv;
    reg  [ENT_CNT_W-1:0]  cur_ent_max;

    always @* begin
        cur_tag_rsv  = {TAG_CNT_W{1'b0}};
        cur_tag_max  = {TAG_CNT_W{1'b0}};
        cur_line_rsv = {LINE_CNT_W{1'b0}};
        cur_line_max = {LINE_CNT_W{1'b0}};
        cur_ent_rsv  = {ENT_CNT_W{1'b0}};
        cur_ent_max  = {ENT_CNT_W{1'b0}};
        for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
            cur_tag_rsv  = cur_tag_rsv | ({TAG_CNT_W{dom_hot_s1[i]}} & regs_d_tag_rsv[i*TAG_CNT_W+:TAG_CNT_W]);
            cur_tag_max  = cur_tag_max | ({TAG_CNT_W{dom_hot_s1[i]}} & regs_d_tag_max[i*TAG_CNT_W+:TAG_CNT_W]);
            cur_line_rsv = cur_line_rsv | ({LINE_CNT_W{dom_hot_s1[i]}} & regs_d_line_rsv[i*LINE_CNT_W+:LINE_CNT_W]);
            cur_line_max = cur_line_max | ({LINE_CNT_W{dom_hot_s1[i]}} & regs_d_line_max[i*LINE_CNT_W+:LINE_CNT_W]);
            cur_ent_rsv  = cur_ent_rsv | ({ENT_CNT_W{dom_hot_s1[i]}} & regs_d_ent_rsv[i*ENT_CNT_W+:ENT_CNT_W]);
            cur_ent_max  = cur_ent_max | ({ENT_CNT_W{dom_hot_s1[i]}} & regs_d_ent_max[i*ENT_CNT_W+:ENT_CNT_W]);
        end
    end

    // Reservation sums with the new value in place of the old
    wire [TAG_SUM_W-1:0]  tag_rsv_sum  = tag_others_s1 + {{DOMAIN_W{1'b0}}, new_tag};
    wire [LINE_SUM_W-1:0] line_rsv_sum = line_others_s1 + {{DOMAIN_W{1'b0}}, new_line};
    wire [ENT_SUM_W-1:0]  ent_rsv_sum  = ent_others_s1 + {{DOMAIN_W{1'b0}}, new_ent};

    // Window end at most 2**48
    wire [ADDR_W:0] win_end_new  = {1'b0, win_base_new_s1} + {1'b0, win_size_new_s1};
    wire            win_end_bad  = win_end_new[ADDR_W] && (win_end_new[ADDR_W-1:0] != {ADDR_W{1'b0}});

    // Slot checks, on the slot as the write would leave it
    wire [DIM_W-1:0] new_dim   = slot_cfg_s1[SLOT_CFG_DIM_LSB +: DIM_W];
    wire             dim_bad   = (new_dim[DIM_ALIGN_W-1:0] != {DIM_ALIGN_W{1'b0}}) ||
                                 (new_dim < DIM_LOW) || (new_dim > DIM_TOP);
    wire             slot_empty = (slot_rows_s1 == {ROWS_W{1'b0}}) || (slot_stride_s1 == {STRIDE_W{1'b0}});

    // Slot extent end, base + (rows - 1) * stride + row_bytes, at most 2^48.
    // Row bytes here include the state word of a STATE slot.
    // Every cycle registers the two half products of rows * stride from the
    // captured operands, the low one with base + row_bytes - stride folded
    // into its adder tree, and the second access cycle adds the two. A row
    // count of zero is refused on its own, so the sum never wraps. The
    // invalidation offer borrows the multiplier in any cycle but the first
    // access cycle of a slot register write.
    wire [FMT_W-1:0]       new_fmt    = slot_cfg_s1[SLOT_CFG_FMT_LSB +: FMT_W];
    wire                   new_update = slot_cfg_s1[SLOT_CFG_UPDATE_BIT];
    wire                   new_state  = slot_cfg_s1[SLOT_CFG_STATE_BIT];
    reg  [ROW_BYTES_W-1:0] data_bytes;

    always @* begin
        case (new_fmt)
            FMT_FP32: data_bytes = {new_dim, 2'b00};
            FMT_INT8: data_bytes = {2'b00, new_dim} + INT8_TAIL_BYTES;
            default:  data_bytes = {1'b0, new_dim, 1'b0};
        endcase
    end

    wire [ROW_BYTES_W-1:0] row_bytes = data_bytes + (new_state ? STATE_WORD_BYTES : {ROW_BYTES_W{1'b0}});

    reg                    apb_setup;
    wire                   offer_mul;
    reg  [ADDR_W-1:0]      offer_base;
    reg  [ROWS_W-1:0]      offer_rows;
    reg  [STRIDE_W-1:0]    offer_stride;
    reg  [ROW_BYTES_W-1:0] offer_bytes;

    // A slot register write's first access cycle follows its setup cycle
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            apb_setup <= 1'b0;
        end else begin
            apb_setup <= apb_psel && !apb_penable;
        end
    end

    wire                   slot_product = apb_setup && write_s1 && slot_sel;
    wire                   use_offer    = offer_mul && !slot_product;
    wire [ADDR_W-1:0]      mul_base     = use_offer ? offer_base : slot_base_s1;
    wire [ROWS_W-1:0]      mul_rows     = use_offer ? offer_rows : slot_rows_s1;
    wire [STRIDE_W-1:0]    mul_stride   = use_offer ? offer_stride : slot_stride_s1;
    wire [ROW_BYTES_W-1:0] mul_bytes    = use_offer ? offer_bytes : row_bytes;

    wire [PART_W-1:0]   low_product = mul_rows[HALF_ROWS_W-1:0] * mul_stride;
    reg  [EXTENT_W-1:0] extent_lo;
    reg  [PART_W-1:0]   extent_hi;

    always @(posedge clk) begin
        extent_lo <= {{(EXTENT_W-PART_W){1'b0}}, low_product} +
                     {{(EXTENT_W-ADDR_W){1'b0}}, mul_base} +
                     {{(EXTENT_W-ROW_BYTES_W){1'b0}}, mul_bytes} -
                     {{(EXTENT_W-STRIDE_W){1'b0}}, mul_stride};
        extent_hi <= mul_rows[ROWS_W-1:HALF_ROWS_W] * mul_stride;
    end

    wire [EXTENT_W-1:0] extent_end = {{(EXTENT_W-PART_W-HALF_ROWS_W){1'b0}}, extent_hi, {HALF_ROWS_W{1'b0}}} +
                                     extent_lo;
    wire                extent_bad = extent_end > EXTENT_TOP;

    // Rows of an update slot never share a byte, and its lines never enter the cache
    wire update_bad = new_update && (slot_cfg_s1[SLOT_CFG_CACHE_BIT] || (new_fmt == FMT_INT8) ||
                                     (slot_stride_s1 < {{(STRIDE_W-ROW_BYTES_W){1'b0}}, row_bytes}));
    wire slot_bad   = slot_cfg_s1[SLOT_CFG_VALID_BIT] && (dim_bad || slot_empty || extent_bad || update_bad);

    // Enable checks: both rings inside a window of the queue's domain
    reg              ring_fits;
    reg              cpl_fits;
    reg  [END_W-1:0] qwin_start;
    reg  [END_W-1:0] qwin_end;

    always @* begin
        ring_fits = 1'b0;
        cpl_fits  = 1'b0;
        for (i = 0; i < WINDOWS_PER_DOMAIN; i = i + 1) begin
            qwin_start = {1'b0, qwin_base_s1[i*ADDR_W +: ADDR_W]};
            qwin_end   = qwin_end_s1[i*END_W +: END_W];
            if (({1'b0, ring_s1} >= qwin_start) && (ring_end_s1 <= qwin_end)) begin
                ring_fits = 1'b1;
            end
            if (({1'b0, cpl_s1} >= qwin_start) && (cpl_end_s1 <= qwin_end)) begin
                cpl_fits = 1'b1;
            end
        end
    end

    wire log2_ok      = (log2_s1 >= MIN_RING_LOG2) && (log2_s1 <= MAX_RING_LOG2);
    wire ctrl_abort   = merged_s1[QCTRL_ABORT_BIT];
    wire ctrl_enable  = merged_s1[QCTRL_ENABLE_BIT];
    wire q_enabled    = |(queue_hot_s1 & regs_q_enable);
    wire q_busy       = |(queue_hot_s1 & dfetch_q_busy);
    wire q_aborting   = |(queue_hot_s1 & queue_aborting);
    wire q_active     = |(queue_hot_s1 & queue_active);
    wire d_active     = |(dom_hot_s1 & domain_active);
    wire abort_req    = ctrl_abort && q_active;
    wire enable_rise  = !abort_req && ctrl_enable && !q_enabled;
    wire enable_bad   = enable_rise && (!log2_ok || q_busy || q_aborting || !ring_fits || !cpl_fits);
    wire abort_take   = abort_req && !q_aborting;
    wire tail_bad     = (merged_s1 >> log2_s1) != {APB_DATA_W{1'b0}};

    reg  rule_bad;

    always @* begin
        case (sel_s1)
            SEL_WEIGHT:       rule_bad = merged_s1[WEIGHT_W-1:0] == {WEIGHT_W{1'b0}};
            SEL_TAG_RSV:      rule_bad = (new_tag > cur_tag_max) || (tag_rsv_sum > TAG_RSV_TOP);
            SEL_TAG_MAX:      rule_bad = (new_tag < TAG_MAX_LOW) || (new_tag > TAG_TOP) || (cur_tag_rsv > new_tag);
            SEL_LINE_RSV:     rule_bad = (new_line > cur_line_max) || (line_rsv_sum > LINE_RSV_TOP);
            SEL_LINE_MAX:     rule_bad = (new_line < LINE_MAX_LOW) || (new_line > LINE_TOP) || (cur_line_rsv > new_line);
            SEL_ENT_RSV:      rule_bad = (new_ent > cur_ent_max) || (ent_rsv_sum > ENT_RSV_TOP);
            SEL_ENT_MAX:      rule_bad = (new_ent < ENT_MAX_LOW) || (new_ent > ENT_TOP) || (cur_ent_rsv > new_ent);
            SEL_WIN_BASE_LO,
            SEL_WIN_SIZE_LO:  rule_bad = (merged_s1[BASE_ALIGN_W-1:0] != {BASE_ALIGN_W{1'b0}}) || win_end_bad;
            SEL_WIN_BASE_HI,
            SEL_WIN_SIZE_HI:  rule_bad = win_end_bad;
            SEL_RING_LO,
            SEL_CPL_LO:       rule_bad = merged_s1[BASE_ALIGN_W-1:0] != {BASE_ALIGN_W{1'b0}};
            SEL_SLOT_BASE_LO: rule_bad = (merged_s1[BASE_ALIGN_W-1:0] != {BASE_ALIGN_W{1'b0}}) || slot_bad;
            SEL_SLOT_STRIDE:  rule_bad = (merged_s1[STRIDE_ALIGN_W-1:0] != {STRIDE_ALIGN_W{1'b0}}) || slot_bad;
            SEL_SLOT_BASE_HI,
            SEL_SLOT_ROWS,
            SEL_SLOT_CFG:     rule_bad = slot_bad;
            SEL_QCTRL:        rule_bad = enable_bad;
            SEL_TAIL:         rule_bad = tail_bad;
            default:          rule_bad = 1'b0;
        endcase
    end

    wire priv_bad   = !priv_s1 && !cls_unpriv;
    wire frozen     = (cls_domain_frozen && d_active) || (cls_queue_frozen && q_active);
    wire write_bad  = write_s1 && (cls_read_only || priv_bad || frozen || rule_bad);
    wire refuse     = (sel_s1 == SEL_NONE) || write_bad;
    wire write_go   = access && write_s1 && !refuse;

    assign apb_pslverr = access && refuse;

    // ------------------------------------------------------------------
    // Domain, window and slot registers

    wire                   win_sel    = (sel_s1 == SEL_WIN_BASE_LO) || (sel_s1 == SEL_WIN_BASE_HI) ||
                                        (sel_s1 == SEL_WIN_SIZE_LO) || (sel_s1 == SEL_WIN_SIZE_HI);
    wire [NUM_DOMAINS-1:0] dom_write  = {NUM_DOMAINS{write_go}} & dom_hot_s1;
    wire [NUM_WINDOWS-1:0] win_write  = {NUM_WINDOWS{write_go && win_sel}} & win_hot_s1;
    wire [NUM_SLOTS-1:0]   slot_entry_write = {NUM_SLOTS{write_go}} & slot_hot_s1;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            regs_d_weight    <= {NUM_DOMAINS{RESET_WEIGHT}};
            regs_d_tag_rsv   <= {NUM_DOMAINS*TAG_CNT_W{1'b0}};
            regs_d_tag_max   <= {NUM_DOMAINS{RESET_TAG_MAX}};
            regs_d_line_rsv  <= {NUM_DOMAINS*LINE_CNT_W{1'b0}};
            regs_d_line_max  <= {NUM_DOMAINS{RESET_LINE_MAX}};
            regs_d_way_mask  <= {NUM_DOMAINS{RESET_WAY_MASK}};
            regs_d_ent_rsv   <= {NUM_DOMAINS*ENT_CNT_W{1'b0}};
            regs_d_ent_max   <= {NUM_DOMAINS{RESET_ENT_MAX}};
            regs_w_base      <= {NUM_WINDOWS*ADDR_W{1'b0}};
            regs_w_size      <= {NUM_WINDOWS*ADDR_W{1'b0}};
            regs_s_base      <= {NUM_SLOTS*ADDR_W{1'b0}};
            regs_s_rows      <= {NUM_SLOTS*ROWS_W{1'b0}};
            regs_s_stride    <= {NUM_SLOTS*STRIDE_W{1'b0}};
            regs_s_dim       <= {NUM_SLOTS*DIM_W{1'b0}};
            regs_s_fmt       <= {NUM_SLOTS*FMT_W{1'b0}};
            regs_s_cacheable <= {NUM_SLOTS{1'b0}};
            regs_s_valid     <= {NUM_SLOTS{1'b0}};
            regs_s_update    <= {NUM_SLOTS{1'b0}};
            regs_s_state     <= {NUM_SLOTS{1'b0}};
            win_end          <= {NUM_WINDOWS*END_W{1'b0}};
            tag_rsv_total    <= {TAG_SUM_W{1'b0}};
            line_rsv_total   <= {LINE_SUM_W{1'b0}};
            ent_rsv_total    <= {ENT_SUM_W{1'b0}};
        end else begin
            for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
                if (dom_write[i]) begin
                    case (sel_s1)
                        SEL_WEIGHT:   regs_d_weight[i*WEIGHT_W+:WEIGHT_W] <= merged_s1[WEIGHT_W-1:0];
                        SEL_TAG_RSV:  regs_d_tag_rsv[i*TAG_CNT_W+:TAG_CNT_W] <= new_tag;
                        SEL_TAG_MAX:  regs_d_tag_max[i*TAG_CNT_W+:TAG_CNT_W] <= new_tag;
                        SEL_LINE_RSV: regs_d_line_rsv[i*LINE_CNT_W+:LINE_CNT_W] <= new_line;
                        SEL_LINE_MAX: regs_d_line_max[i*LINE_CNT_W+:LINE_CNT_W] <= new_line;
                        SEL_WAY_MASK: regs_d_way_mask[i*WAY_MASK_W+:WAY_MASK_W] <= merged_s1[WAY_MASK_W-1:0];
                        SEL_ENT_RSV:  regs_d_ent_rsv[i*ENT_CNT_W+:ENT_CNT_W] <= new_ent;
                        SEL_ENT_MAX:  regs_d_ent_max[i*ENT_CNT_W+:ENT_CNT_W] <= new_ent;
                        default: ;
                    endcase
                end
            end

            if (write_go && (sel_s1 == SEL_TAG_RSV)) begin
                tag_rsv_total <= tag_rsv_sum;
            end
            if (write_go && (sel_s1 == SEL_LINE_RSV)) begin
                line_rsv_total <= line_rsv_sum;
            end
            if (write_go && (sel_s1 == SEL_ENT_RSV)) begin
                ent_rsv_total <= ent_rsv_sum;
            end

            for (i = 0; i < NUM_WINDOWS; i = i + 1) begin
                if (win_write[i]) begin
                    regs_w_base[i*ADDR_W+:ADDR_W] <= win_base_new_s1;
                    regs_w_size[i*ADDR_W+:ADDR_W] <= win_size_new_s1;
                    win_end[i*END_W+:END_W]       <= win_end_new;
                end
            end

            for (i = 0; i < NUM_SLOTS; i = i + 1) begin
                if (slot_entry_write[i]) begin
                    case (sel_s1)
                        SEL_SLOT_BASE_LO, SEL_SLOT_BASE_HI: regs_s_base[i*ADDR_W+:ADDR_W] <= wide_new_s1;
                        SEL_SLOT_ROWS:   regs_s_rows[i*ROWS_W+:ROWS_W] <= merged_s1[ROWS_W-1:0];
                        SEL_SLOT_STRIDE: regs_s_stride[i*STRIDE_W+:STRIDE_W] <= merged_s1[STRIDE_W-1:0];
                        SEL_SLOT_CFG: begin
                            regs_s_dim[i*DIM_W+:DIM_W] <= new_dim;
                            regs_s_fmt[i*FMT_W+:FMT_W] <= new_fmt;
                            regs_s_cacheable[i]        <= merged_s1[SLOT_CFG_CACHE_BIT];
                            regs_s_valid[i]            <= merged_s1[SLOT_CFG_VALID_BIT];
                            regs_s_update[i]           <= new_update;
                            regs_s_state[i]            <= new_state;
                        end
                        default: ;
                    endcase
                end
            end
        end
    end

    // ------------------------------------------------------------------
    // Cache invalidation

    // We keep a pending bit per slot and offer the cache one pending slot at a
    // time with its extent in lines, formed from the slot registers with the
    // extent multiplier. A request for the slot on offer, once the offer is
    // out, sets the slot's second bit, and the done pulse then re-offers the
    // slot instead of clearing it, so the final registers are always swept.

    // Requests, with only the strobed bytes of a CACHE_INVAL write. The
    // pending bit is set at the edge that makes the new values visible, so
    // lookups bypass the cache from that cycle on.
    wire                 slot_write    = write_go && slot_sel;
    wire                 inval_write   = write_go && (sel_s1 == SEL_CACHE_INVAL);
    wire [NUM_SLOTS-1:0] inval_request = (inval_write ? strobed_s1[NUM_SLOTS-1:0] : {NUM_SLOTS{1'b0}}) |
                                         (slot_write ? slot_hot_s1 : {NUM_SLOTS{1'b0}});

    // Offer states
    localparam OFFER_W = 3;
    localparam [OFFER_W-1:0] OFFER_IDLE = 3'd0;
    localparam [OFFER_W-1:0] OFFER_LOAD = 3'd1;
    localparam [OFFER_W-1:0] OFFER_MUL = 3'd2;
    localparam [OFFER_W-1:0] OFFER_SUM = 3'd3;
    localparam [OFFER_W-1:0] OFFER_OUT = 3'd4;
    localparam [OFFER_W-1:0] OFFER_SWEEP = 3'd5;

    reg  [OFFER_W-1:0]   offer_state;
    reg  [NUM_SLOTS-1:0] inval_again;
    reg                  offer_empty;

    wire [NUM_SLOTS-1:0] offer_hot  = {{(NUM_SLOTS - 1) {1'b0}}, 1'b1} << regs_inval_slot;
    wire                 offer_hit  = |(inval_request & offer_hot);
    wire                 offer_seen = (offer_state == OFFER_OUT) || (offer_state == OFFER_SWEEP);
    wire                 offer_done = (offer_state == OFFER_SWEEP) && cache_inval_done;

    assign regs_inval_valid = offer_state == OFFER_OUT;
    assign offer_mul        = offer_state == OFFER_MUL;

    // Slot choice
    wire [NUM_SLOTS-1:0] pick_grant;
    wire                 pick_any;
    reg  [SLOT_ID_W-1:0] pick_slot;

    emp_rr_arb #(
        .N(NUM_SLOTS)
    ) u_inval_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (regs_s_inval_pending),
        .advance(offer_state == OFFER_IDLE),
        .grant  (pick_grant),
        .any    (pick_any)
    );

    always @* begin
        pick_slot = {SLOT_ID_W{1'b0}};
        for (i = 0; i < NUM_SLOTS; i = i + 1) begin
            pick_slot = pick_slot | ({SLOT_ID_W{pick_grant[i]}} & i[SLOT_ID_W-1:0]);
        end
    end

    // A request for the slot while its extent is formed starts the forming
    // again, so an offer never carries registers older than its first cycle
    // out.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            offer_state     <= OFFER_IDLE;
            regs_inval_slot <= {SLOT_ID_W{1'b0}};
        end else begin
            case (offer_state)
                OFFER_IDLE: begin
                    if (pick_any) begin
                        offer_state     <= OFFER_LOAD;
                        regs_inval_slot <= pick_slot;
                    end
                end
                OFFER_LOAD: begin
                    if (!offer_hit) begin
                        offer_state <= OFFER_MUL;
                    end
                end
                OFFER_MUL: begin
                    if (offer_hit) begin
                        offer_state <= OFFER_LOAD;
                    end else if (use_offer) begin
                        offer_state <= OFFER_SUM;
                    end
                end
                OFFER_SUM: begin
                    offer_state <= offer_hit ? OFFER_LOAD : OFFER_OUT;
                end
                OFFER_OUT: begin
                    if (cache_inval_ready) begin
                        offer_state <= OFFER_SWEEP;
                    end
                end
                default: begin
                    if (cache_inval_done) begin
                        offer_state <= OFFER_IDLE;
                    end
                end
            endcase
        end
    end

    // Operands of the slot on offer
    reg  [ADDR_W-1:0]      sel_base;
    reg  [ROWS_W-1:0]      sel_rows;
    reg  [STRIDE_W-1:0]    sel_stride;
    reg  [DIM_W-1:0]       sel_dim;
    reg  [FMT_W-1:0]       sel_fmt;
    reg                    sel_state;
    reg  [ROW_BYTES_W-1:0] sel_data_bytes;

    always @* begin
        sel_base   = {ADDR_W{1'b0}};
        sel_rows   = {ROWS_W{1'b0}};
        sel_stride = {STRIDE_W{1'b0}};
        sel_dim    = {DIM_W{1'b0}};
        sel_fmt    = {FMT_W{1'b0}};
        sel_state  = |(offer_hot & regs_s_state);
        for (i = 0; i < NUM_SLOTS; i = i + 1) begin
            sel_base   = sel_base | ({ADDR_W{offer_hot[i]}} & regs_s_base[i*ADDR_W+:ADDR_W]);
            sel_rows   = sel_rows | ({ROWS_W{offer_hot[i]}} & regs_s_rows[i*ROWS_W+:ROWS_W]);
            sel_stride = sel_stride | ({STRIDE_W{offer_hot[i]}} & regs_s_stride[i*STRIDE_W+:STRIDE_W]);
            sel_dim    = sel_dim | ({DIM_W{offer_hot[i]}} & regs_s_dim[i*DIM_W+:DIM_W]);
            sel_fmt    = sel_fmt | ({FMT_W{offer_hot[i]}} & regs_s_fmt[i*FMT_W+:FMT_W]);
        end
        case (sel_fmt)
            FMT_FP32: sel_data_bytes = {sel_dim, 2'b00};
            FMT_INT8: sel_data_bytes = {2'b00, sel_dim} + INT8_TAIL_BYTES;
            default:  sel_data_bytes = {1'b0, sel_dim, 1'b0};
        endcase
    end

    wire [ROW_BYTES_W-1:0] sel_row_bytes = sel_data_bytes + (sel_state ? STATE_WORD_BYTES : {ROW_BYTES_W{1'b0}});

    // The multiplier gets the row bytes less one, so its sum is the last byte
    // of the extent and gives the last line without another adder. A slot
    // with no rows or no row bytes is offered as its first line alone, and an
    // end past 2^48 as every line up to the top.
    always @(posedge clk) begin
        if (offer_state == OFFER_LOAD) begin
            offer_base   <= sel_base;
            offer_rows   <= sel_rows;
            offer_stride <= sel_stride;
            offer_bytes  <= sel_row_bytes - 1'b1;
            offer_empty  <= (sel_rows == {ROWS_W{1'b0}}) || (sel_row_bytes == {ROW_BYTES_W{1'b0}});
        end
        if (offer_state == OFFER_SUM) begin
            regs_inval_first <= offer_base[ADDR_W-1:LINE_OFS_W];
            if (offer_empty) begin
                regs_inval_last <= offer_base[ADDR_W-1:LINE_OFS_W];
            end else if (extent_end[EXTENT_W-1:ADDR_W] != {(EXTENT_W - ADDR_W) {1'b0}}) begin
                regs_inval_last <= {LINE_ADDR_W{1'b1}};
            end else begin
                regs_inval_last <= extent_end[ADDR_W-1:LINE_OFS_W];
            end
        end
    end

    // Pending and second bits. A request in the cycle of the done pulse
    // keeps the slot pending like a second bit does.
    wire [NUM_SLOTS-1:0] done_hot  = offer_done ? offer_hot : {NUM_SLOTS{1'b0}};
    wire [NUM_SLOTS-1:0] seen_hot  = offer_seen ? offer_hot : {NUM_SLOTS{1'b0}};
    wire [NUM_SLOTS-1:0] inval_end = done_hot & ~inval_again;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            regs_s_inval_pending <= {NUM_SLOTS{1'b0}};
            inval_again          <= {NUM_SLOTS{1'b0}};
        end else begin
            regs_s_inval_pending <= inval_request | (regs_s_inval_pending & ~inval_end);
            inval_again          <= (inval_again | (inval_request & seen_hot)) & ~done_hot;
        end
    end

    // ------------------------------------------------------------------
    // Queue registers

    // A RING or CPL write moves its ring, and a CFG write resizes both
    wire [NUM_QUEUES-1:0]  queue_write = {NUM_QUEUES{write_go}} & queue_hot_s1;
    wire                   cfg_write  = (sel_s1 == SEL_QCFG);
    wire [RING_LOG2_W-1:0] end_log2   = cfg_write ? merged_s1[QCFG_LOG2_LSB +: RING_LOG2_W] : log2_s1;
    wire [ADDR_W-1:0]      ring_start = cfg_write ? ring_s1 : wide_new_s1;
    wire [ADDR_W-1:0]      cpl_start  = cfg_write ? cpl_s1 : wide_new_s1;
    wire [SHIFT_W-1:0]     ring_shift = {1'b0, end_log2} + DESC_SHIFT;
    wire [SHIFT_W-1:0]     cpl_shift  = {1'b0, end_log2} + CPL_SHIFT;
    wire [END_W-1:0]       ring_end_new = {1'b0, ring_start} + ({{ADDR_W{1'b0}}, 1'b1} << ring_shift);
    wire [END_W-1:0]       cpl_end_new  = {1'b0, cpl_start} + ({{ADDR_W{1'b0}}, 1'b1} << cpl_shift);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            regs_q_ring_base <= {NUM_QUEUES*ADDR_W{1'b0}};
            regs_q_cpl_base  <= {NUM_QUEUES*ADDR_W{1'b0}};
            regs_q_log2size  <= {NUM_QUEUES*RING_LOG2_W{1'b0}};
            regs_q_domain    <= {NUM_QUEUES*DOMAIN_W{1'b0}};
            regs_q_oob_fault <= {NUM_QUEUES{1'b0}};
            regs_q_enable    <= {NUM_QUEUES{1'b0}};
            regs_q_tail      <= {NUM_QUEUES*RING_PTR_W{1'b0}};
            regs_q_abort     <= {NUM_QUEUES{1'b0}};
            irq_enable       <= {NUM_QUEUES*IRQ_W{1'b0}};
            ring_end         <= {NUM_QUEUES{RING_END_RESET}};
            cpl_end          <= {NUM_QUEUES{CPL_END_RESET}};
        end else begin
            regs_q_abort <= {NUM_QUEUES{1'b0}};
            for (i = 0; i < NUM_QUEUES; i = i + 1) begin
                if (queue_write[i]) begin
                    case (sel_s1)
                        SEL_RING_LO, SEL_RING_HI: begin
                            regs_q_ring_base[i*ADDR_W+:ADDR_W] <= wide_new_s1;
                            ring_end[i*END_W+:END_W]           <= ring_end_new;
                        end
                        SEL_CPL_LO, SEL_CPL_HI: begin
                            regs_q_cpl_base[i*ADDR_W+:ADDR_W] <= wide_new_s1;
                            cpl_end[i*END_W+:END_W]           <= cpl_end_new;
                        end
                        SEL_QCFG: begin
                            ring_end[i*END_W+:END_W]                    <= ring_end_new;
                            cpl_end[i*END_W+:END_W]                     <= cpl_end_new;
                            regs_q_log2size[i*RING_LOG2_W+:RING_LOG2_W] <= merged_s1[QCFG_LOG2_LSB+:RING_LOG2_W];
                            regs_q_domain[i*DOMAIN_W+:DOMAIN_W]         <= merged_s1[QCFG_DOMAIN_LSB+:DOMAIN_W];
                            regs_q_oob_fault[i]                         <= merged_s1[QCFG_OOB_FAULT_BIT];
                        end
                        SEL_QCTRL: begin
                            if (abort_req) begin
                                if (abort_take) begin
                                    regs_q_enable[i] <= 1'b0;
                                    regs_q_abort[i]  <= 1'b1;
                                end
                            end else begin
                                regs_q_enable[i] <= ctrl_enable;
                                if (enable_rise) begin
                                    regs_q_tail[i*RING_PTR_W+:RING_PTR_W] <= {RING_PTR_W{1'b0}};
                                end
                            end
                        end
                        SEL_TAIL:       regs_q_tail[i*RING_PTR_W+:RING_PTR_W] <= merged_s1[RING_PTR_W-1:0];
                        SEL_IRQ_ENABLE: irq_enable[i*IRQ_W+:IRQ_W] <= merged_s1[IRQ_W-1:0];
                        default: ;
                    endcase
                end
            end
        end
    end

    // ------------------------------------------------------------------
    // Completions, interrupt status and counters

    wire [QUEUE_W-1:0] cpl_queue = wr_cpl_jslot[JSLOT_W-1:JSEQ_W];
    wire               cpl_error = wr_cpl_code != CODE_OK;
    wire               w1c_write = write_go && (sel_s1 == SEL_IRQ_STATUS);
    reg  [NUM_QUEUES*IRQ_W-1:0]       irq_status_next;
    reg  [NUM_QUEUES*CPL_COUNT_W-1:0] cpl_count_next;
    reg  [IRQ_W-1:0]                  status_event;
    reg  [IRQ_W-1:0]                  status_clear;

    // An event wins over a same-cycle W1C write
    always @* begin
        irq_status_next = irq_status;
        cpl_count_next  = cpl_count;
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            status_event = {IRQ_W{1'b0}};
            if (wr_cpl_valid && (cpl_queue == i[QUEUE_W-1:0])) begin
                status_event[QIRQ_CPL_BIT] = 1'b1;
                status_event[QIRQ_ERR_BIT] = cpl_error;
                cpl_count_next[i*CPL_COUNT_W +: CPL_COUNT_W] = cpl_count[i*CPL_COUNT_W +: CPL_COUNT_W] + 1'b1;
            end
            status_event[QIRQ_ABORT_BIT] = abort_q_done[i];
            status_clear = (w1c_write && queue_hot_s1[i]) ? strobed_s1[IRQ_W-1:0] : {IRQ_W{1'b0}};
            irq_status_next[i*IRQ_W +: IRQ_W] = (irq_status[i*IRQ_W +: IRQ_W] & ~status_clear) | status_event;
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            irq_status <= {NUM_QUEUES*IRQ_W{1'b0}};
            cpl_count  <= {NUM_QUEUES*CPL_COUNT_W{1'b0}};
        end else begin
            irq_status <= irq_status_next;
            cpl_count  <= cpl_count_next;
        end
    end

    always @* begin
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            irq[i] = |(irq_status[i*IRQ_W+:IRQ_W] & irq_enable[i*IRQ_W+:IRQ_W]);
        end
    end

    // ------------------------------------------------------------------
    // Error log

    wire log_ctrl_write = write_go && (sel_s1 == SEL_LOG_CTRL);

    emp_regs_log #(
        .WIDTH     (LOG_ENTRY_W),
        .DEPTH     (LOG_DEPTH),
        .CNT_W     (LOG_COUNT_W),
        .OVERFLOW_W(OVERFLOW_W)
    ) u_log (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(wr_cpl_valid && cpl_error),
        .push_entry({wr_cpl_code, cpl_queue, wr_cpl_cookie, wr_cpl_detail}),
        .pop       (log_ctrl_write && merged_s1[LOG_CTRL_POP_BIT] && log_head_valid),
        .clear     (log_ctrl_write && merged_s1[LOG_CTRL_CLEAR_BIT]),
        .head_valid(log_head_valid),
        .head_entry(log_head),
        .count     (log_count),
        .overflow  (log_overflow)
    );

endmodule
