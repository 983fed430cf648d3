// Setup phase of the APB register block. We decode the address, read the
// addressed register, merge the write data under PSTRB and capture the
// operands of the refusal rules, so the access phase in emp_regs only checks
// the rules against current activity and commits.
module emp_regs_apb (
    clk,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    regs_q_ring_base,
    regs_q_cpl_base,
    regs_q_log2size,
    regs_q_domain,
    regs_q_oob_fault,
    regs_q_enable,
    regs_q_tail,
    regs_d_weight,
    regs_d_tag_rsv,
    regs_d_tag_max,
    regs_d_line_rsv,
    regs_d_line_max,
    regs_d_way_mask,
    regs_d_ent_rsv,
    regs_d_ent_max,
    regs_w_base,
    regs_w_size,
    regs_s_base,
    regs_s_rows,
    regs_s_stride,
    regs_s_dim,
    regs_s_fmt,
    regs_s_cacheable,
    regs_s_valid,
    regs_s_update,
    regs_s_state,
    dfetch_q_head,
    dfetch_q_busy,
    queue_aborting,
    irq,
    irq_status,
    irq_enable,
    cpl_count,
    log_head_valid,
    log_head,
    log_count,
    log_overflow,
    regs_s_inval_pending,
    ring_end,
    cpl_end,
    win_end,
    tag_rsv_total,
    line_rsv_total,
    ent_rsv_total,
    access_s1,
    sel_s1,
    dom_hot_s1,
    win_hot_s1,
    slot_hot_s1,
    queue_hot_s1,
    write_s1,
    priv_s1,
    read_s1,
    merged_s1,
    strobed_s1,
    wide_new_s1,
    win_base_new_s1,
    win_size_new_s1,
    ring_s1,
    cpl_s1,
    log2_s1,
    qwin_base_s1,
    qwin_end_s1,
    slot_base_s1,
    slot_rows_s1,
    slot_stride_s1,
    slot_cfg_s1,
    ring_end_s1,
    cpl_end_s1,
    tag_others_s1,
    line_others_s1,
    ent_others_s1
);

    `include "emp_defs.vh"
    `include "emp_regmap.vh"
    `include "emp_regs_sel.vh"

    localparam STRB_W = APB_DATA_W / 8;
    localparam PROT_W = 3;
    localparam WAY_MASK_W = 4;
    localparam IRQ_W = 3;
    localparam HALF_W = 16;
    localparam OFS_W = 8;
    localparam WIN_ID_W = DOMAIN_W + 1;
    localparam CPL_COUNT_W = 32;
    localparam LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
    localparam OVERFLOW_W = 16;
    localparam LOG_ENTRY_W = CODE_W + QUEUE_W + COOKIE_W + DETAIL_W;
    localparam END_W = ADDR_W + 1;
    localparam TAG_SUM_W = TAG_CNT_W + DOMAIN_W;
    localparam LINE_SUM_W = LINE_CNT_W + DOMAIN_W;
    localparam ENT_SUM_W = ENT_CNT_W + DOMAIN_W;

    // Field positions not in the register map include
    localparam LOG_INFO_QUEUE_LSB = 8;
    localparam LOG_STATUS_OVERFLOW_LSB = 16;

    // Address decode
    localparam DOMAIN_SHIFT = $clog2(DOMAIN_STRIDE);
    localparam QUEUE_SHIFT = $clog2(QUEUE_STRIDE);
    localparam WIN_SHIFT = $clog2(DREG_WIN_STRIDE);
    localparam SLOT_SHIFT = $clog2(DREG_SLOT_STRIDE);
    localparam DOMAIN_REL_W = DOMAIN_SHIFT + DOMAIN_W;
    localparam QUEUE_REL_W = QUEUE_SHIFT + QUEUE_W;
    localparam [APB_ADDR_W-1:0] DOMAIN_END = DOMAIN_BASE + NUM_DOMAINS * DOMAIN_STRIDE;
    localparam [APB_ADDR_W-1:0] QUEUE_END = QUEUE_BASE + NUM_QUEUES * QUEUE_STRIDE;
    localparam [OFS_W-1:0] WIN_END = DREG_WIN_BASE + WINDOWS_PER_DOMAIN * DREG_WIN_STRIDE;
    localparam [OFS_W-1:0] SLOT_END = DREG_SLOT_BASE + SLOTS_PER_DOMAIN * DREG_SLOT_STRIDE;
    localparam [OFS_W-1:0] WIN_REG_MASK = DREG_WIN_STRIDE - 8'd1;
    localparam [OFS_W-1:0] SLOT_REG_MASK = DREG_SLOT_STRIDE - 8'd1;

    input wire clk;
    input wire apb_psel;
    input wire apb_penable;
    input wire apb_pwrite;
    input wire [APB_ADDR_W-1:0] apb_paddr;
    input wire [APB_DATA_W-1:0] apb_pwdata;
    input wire [STRB_W-1:0] apb_pstrb;
    input wire [PROT_W-1:0] apb_pprot;

    // Register values
    input wire [NUM_QUEUES*ADDR_W-1:0] regs_q_ring_base;
    input wire [NUM_QUEUES*ADDR_W-1:0] regs_q_cpl_base;
    input wire [NUM_QUEUES*RING_LOG2_W-1:0] regs_q_log2size;
    input wire [NUM_QUEUES*DOMAIN_W-1:0] regs_q_domain;
    input wire [NUM_QUEUES-1:0] regs_q_oob_fault;
    input wire [NUM_QUEUES-1:0] regs_q_enable;
    input wire [NUM_QUEUES*RING_PTR_W-1:0] regs_q_tail;
    input wire [NUM_DOMAINS*WEIGHT_W-1:0] regs_d_weight;
    input wire [NUM_DOMAINS*TAG_CNT_W-1:0] regs_d_tag_rsv;
    input wire [NUM_DOMAINS*TAG_CNT_W-1:0] regs_d_tag_max;
    input wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_rsv;
    input wire [NUM_DOMAINS*LINE_CNT_W-1:0] regs_d_line_max;
    input wire [NUM_DOMAINS*WAY_MASK_W-1:0] regs_d_way_mask;
    input wire [NUM_DOMAINS*ENT_CNT_W-1:0] regs_d_ent_rsv;
    input wire [NUM_DOMAINS*ENT_CNT_W-1:0] regs_d_ent_max;
    input wire [NUM_WINDOWS*ADDR_W-1:0] regs_w_base;
    input wire [NUM_WINDOWS*ADDR_W-1:0] regs_w_size;
    input wire [NUM_SLOTS*ADDR_W-1:0] regs_s_base;
    input wire [NUM_SLOTS*ROWS_W-1:0] regs_s_rows;
    input wire [NUM_SLOTS*STRIDE_W-1:0] regs_s_stride;
    input wire [NUM_SLOTS*DIM_W-1:0] regs_s_dim;
    input wire [NUM_SLOTS*FMT_W-1:0] regs_s_fmt;
    input wire [NUM_SLOTS-1:0] regs_s_cacheable;
    input wire [NUM_SLOTS-1:0] regs_s_valid;
    input wire [NUM_SLOTS-1:0] regs_s_update;
    input wire [NUM_SLOTS-1:0] regs_s_state;

    // Status
    input wire [NUM_QUEUES*RING_PTR_W-1:0] dfetch_q_head;
    input wire [NUM_QUEUES-1:0] dfetch_q_busy;
    input wire [NUM_QUEUES-1:0] queue_aborting;
    input wire [NUM_QUEUES-1:0] irq;
    input wire [NUM_QUEUES*IRQ_W-1:0] irq_status;
    input wire [NUM_QUEUES*IRQ_W-1:0] irq_enable;
    input wire [NUM_QUEUES*CPL_COUNT_W-1:0] cpl_count;
    input wire log_head_valid;
    input wire [LOG_ENTRY_W-1:0] log_head;
    input wire [LOG_COUNT_W-1:0] log_count;
    input wire [OVERFLOW_W-1:0] log_overflow;
    input wire [NUM_SLOTS-1:0] regs_s_inval_pending;

    // Derived ends and totals
    input wire [NUM_QUEUES*END_W-1:0] ring_end;
    input wire [NUM_QUEUES*END_W-1:0] cpl_end;
    input wire [NUM_WINDOWS*END_W-1:0] win_end;
    input wire [TAG_SUM_W-1:0] tag_rsv_total;
    input wire [LINE_SUM_W-1:0] line_rsv_total;
    input wire [ENT_SUM_W-1:0] ent_rsv_total;

    // Captured access
    output reg access_s1;
    output reg [SEL_W-1:0] sel_s1;
    output reg [NUM_DOMAINS-1:0] dom_hot_s1;
    output reg [NUM_WINDOWS-1:0] win_hot_s1;
    output reg [NUM_SLOTS-1:0] slot_hot_s1;
    output reg [NUM_QUEUES-1:0] queue_hot_s1;
    output reg write_s1;
    output reg priv_s1;
    output reg [APB_DATA_W-1:0] read_s1;
    output reg [APB_DATA_W-1:0] merged_s1;
    output reg [APB_DATA_W-1:0] strobed_s1;
    output reg [ADDR_W-1:0] wide_new_s1;
    output reg [ADDR_W-1:0] win_base_new_s1;
    output reg [ADDR_W-1:0] win_size_new_s1;
    output reg [ADDR_W-1:0] ring_s1;
    output reg [ADDR_W-1:0] cpl_s1;
    output reg [RING_LOG2_W-1:0] log2_s1;
    output reg [2*ADDR_W-1:0] qwin_base_s1;
    output reg [2*END_W-1:0] qwin_end_s1;
    output reg [ADDR_W-1:0] slot_base_s1;
    output reg [ROWS_W-1:0] slot_rows_s1;
    output reg [STRIDE_W-1:0] slot_stride_s1;
    output reg [APB_DATA_W-1:0] slot_cfg_s1;
    output reg [END_W-1:0] ring_end_s1;
    output reg [END_W-1:0] cpl_end_s1;
    output reg [TAG_SUM_W-1:0] tag_others_s1;
    output reg [LINE_SUM_W-1:0] line_others_s1;
    output reg [ENT_SUM_W-1:0] ent_others_s1;

    integer i;

    // Oldest log entry
    wire [CODE_W-1:0]      log_code   = log_head_valid ? log_head[LOG_ENTRY_W-1 -: CODE_W] : {CODE_W{1'b0}};
    wire [QUEUE_W-1:0]     log_queue  = log_head_valid ? log_head[COOKIE_W+DETAIL_W +: QUEUE_W] : {QUEUE_W{1'b0}};
    wire [COOKIE_W-1:0]    log_cookie = log_head_valid ? log_head[DETAIL_W +: COOKIE_W] : {COOKIE_W{1'b0}};
    wire [DETAIL_W-1:0]    log_detail = log_head_valid ? log_head[DETAIL_W-1:0] : {DETAIL_W{1'b0}};

    wire [DOMAIN_REL_W-1:0] domain_rel = apb_paddr[DOMAIN_REL_W-1:0] - DOMAIN_BASE[DOMAIN_REL_W-1:0];
    wire [QUEUE_REL_W-1:0]  queue_rel  = apb_paddr[QUEUE_REL_W-1:0] - QUEUE_BASE[QUEUE_REL_W-1:0];
    wire [OFS_W-1:0]      domain_ofs = domain_rel[OFS_W-1:0];
    wire [OFS_W-1:0]      queue_ofs  = {{(OFS_W-QUEUE_SHIFT){1'b0}}, queue_rel[QUEUE_SHIFT-1:0]};
    wire [OFS_W-1:0]      win_rel    = domain_ofs - DREG_WIN_BASE;
    wire [OFS_W-1:0]      slot_rel   = domain_ofs - DREG_SLOT_BASE;
    wire                  domain_hit = (apb_paddr >= DOMAIN_BASE) && (apb_paddr < DOMAIN_END);
    wire                  queue_hit  = (apb_paddr >= QUEUE_BASE) && (apb_paddr < QUEUE_END);

    wire [DOMAIN_W-1:0]  dom_s0   = domain_rel[DOMAIN_SHIFT +: DOMAIN_W];
    wire [WIN_ID_W-1:0]  win_s0   = {dom_s0, win_rel[WIN_SHIFT]};
    wire [SLOT_ID_W-1:0] slot_s0  = {dom_s0, slot_rel[SLOT_SHIFT +: SLOT_W]};
    wire [QUEUE_W-1:0]   queue_s0 = queue_rel[QUEUE_SHIFT +: QUEUE_W];
    reg  [SEL_W-1:0]     sel_s0;

    always @* begin
        sel_s0 = SEL_NONE;
        if (domain_hit) begin
            if (domain_ofs < DREG_WIN_BASE) begin
                case (domain_ofs)
                    DREG_WEIGHT:   sel_s0 = SEL_WEIGHT;
                    DREG_TAG_RSV:  sel_s0 = SEL_TAG_RSV;
                    DREG_TAG_MAX:  sel_s0 = SEL_TAG_MAX;
                    DREG_LINE_RSV: sel_s0 = SEL_LINE_RSV;
                    DREG_LINE_MAX: sel_s0 = SEL_LINE_MAX;
                    DREG_WAY_MASK: sel_s0 = SEL_WAY_MASK;
                    DREG_ENT_RSV:  sel_s0 = SEL_ENT_RSV;
                    DREG_ENT_MAX:  sel_s0 = SEL_ENT_MAX;
                    default:       sel_s0 = SEL_NONE;
                endcase
            end else if (domain_ofs < WIN_END) begin
                case (win_rel & WIN_REG_MASK)
                    WREG_BASE_LO: sel_s0 = SEL_WIN_BASE_LO;
                    WREG_BASE_HI: sel_s0 = SEL_WIN_BASE_HI;
                    WREG_SIZE_LO: sel_s0 = SEL_WIN_SIZE_LO;
                    WREG_SIZE_HI: sel_s0 = SEL_WIN_SIZE_HI;
                    default:      sel_s0 = SEL_NONE;
                endcase
            end else if (domain_ofs < SLOT_END) begin
                case (slot_rel & SLOT_REG_MASK)
                    SREG_BASE_LO: sel_s0 = SEL_SLOT_BASE_LO;
                    SREG_BASE_HI: sel_s0 = SEL_SLOT_BASE_HI;
                    SREG_ROWS:    sel_s0 = SEL_SLOT_ROWS;
                    SREG_STRIDE:  sel_s0 = SEL_SLOT_STRIDE;
                    SREG_CFG:     sel_s0 = SEL_SLOT_CFG;
                    default:      sel_s0 = SEL_NONE;
                endcase
            end
        end else if (queue_hit) begin
            case (queue_ofs)
                QREG_RING_LO:    sel_s0 = SEL_RING_LO;
                QREG_RING_HI:    sel_s0 = SEL_RING_HI;
                QREG_CPL_LO:     sel_s0 = SEL_CPL_LO;
                QREG_CPL_HI:     sel_s0 = SEL_CPL_HI;
                QREG_CFG:        sel_s0 = SEL_QCFG;
                QREG_CTRL:       sel_s0 = SEL_QCTRL;
                QREG_STATUS:     sel_s0 = SEL_QSTATUS;
                QREG_HEAD:       sel_s0 = SEL_HEAD;
                QREG_TAIL:       sel_s0 = SEL_TAIL;
                QREG_CPL_COUNT:  sel_s0 = SEL_CPL_COUNT;
                QREG_IRQ_STATUS: sel_s0 = SEL_IRQ_STATUS;
                QREG_IRQ_ENABLE: sel_s0 = SEL_IRQ_ENABLE;
                default:         sel_s0 = SEL_NONE;
            endcase
        end else begin
            case (apb_paddr)
                REG_ID:            sel_s0 = SEL_ID;
                REG_IRQ_PENDING:   sel_s0 = SEL_IRQ_PENDING;
                REG_LOG_STATUS:    sel_s0 = SEL_LOG_STATUS;
                REG_LOG_INFO:      sel_s0 = SEL_LOG_INFO;
                REG_LOG_COOKIE_LO: sel_s0 = SEL_LOG_COOKIE_LO;
                REG_LOG_COOKIE_HI: sel_s0 = SEL_LOG_COOKIE_HI;
                REG_LOG_DETAIL_LO: sel_s0 = SEL_LOG_DETAIL_LO;
                REG_LOG_DETAIL_HI: sel_s0 = SEL_LOG_DETAIL_HI;
                REG_LOG_CTRL:      sel_s0 = SEL_LOG_CTRL;
                REG_CACHE_INVAL:   sel_s0 = SEL_CACHE_INVAL;
                default:           sel_s0 = SEL_NONE;
            endcase
        end
    end

    // Index decode
    reg [NUM_DOMAINS-1:0] dom_hot_s0;
    reg [NUM_WINDOWS-1:0] win_hot_s0;
    reg [NUM_SLOTS-1:0]   slot_hot_s0;
    reg [NUM_QUEUES-1:0]  queue_hot_s0;

    always @* begin
        for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
            dom_hot_s0[i] = dom_s0 == i[DOMAIN_W-1:0];
        end
        for (i = 0; i < NUM_WINDOWS; i = i + 1) begin
            win_hot_s0[i] = win_s0 == i[WIN_ID_W-1:0];
        end
        for (i = 0; i < NUM_SLOTS; i = i + 1) begin
            slot_hot_s0[i] = slot_s0 == i[SLOT_ID_W-1:0];
        end
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            queue_hot_s0[i] = queue_s0 == i[QUEUE_W-1:0];
        end
    end

    // Current values of the addressed registers, an OR over the decoded index
    reg [WEIGHT_W-1:0]    cur_weight;
    reg [TAG_CNT_W-1:0]   cur_tag_rsv;
    reg [TAG_CNT_W-1:0]   cur_tag_max;
    reg [LINE_CNT_W-1:0]  cur_line_rsv;
    reg [LINE_CNT_W-1:0]  cur_line_max;
    reg [WAY_MASK_W-1:0]  cur_way_mask;
    reg [ENT_CNT_W-1:0]   cur_ent_rsv;
    reg [ENT_CNT_W-1:0]   cur_ent_max;
    reg [ADDR_W-1:0]      cur_win_base;
    reg [ADDR_W-1:0]      cur_win_size;
    reg [ADDR_W-1:0]      cur_slot_base;
    reg [ROWS_W-1:0]      cur_slot_rows;
    reg [STRIDE_W-1:0]    cur_slot_stride;
    reg [DIM_W-1:0]       cur_slot_dim;
    reg [FMT_W-1:0]       cur_slot_fmt;
    reg                   cur_slot_cacheable;
    reg                   cur_slot_valid;
    reg                   cur_slot_update;
    reg                   cur_slot_state;
    reg [ADDR_W-1:0]      cur_ring;
    reg [ADDR_W-1:0]      cur_cpl;
    reg [RING_LOG2_W-1:0] cur_log2;
    reg [DOMAIN_W-1:0]    cur_domain;
    reg                   cur_oob_fault;
    reg                   cur_enable;
    reg                   cur_busy;
    reg                   cur_aborting;
    reg [RING_PTR_W-1:0]  cur_head;
    reg [RING_PTR_W-1:0]  cur_tail;
    reg [CPL_COUNT_W-1:0] cur_cpl_count;
    reg [IRQ_W-1:0]       cur_status;
    reg [IRQ_W-1:0]       cur_irq_en;
    reg [END_W-1:0]       cur_ring_end;
    reg [END_W-1:0]       cur_cpl_end;

    always @* begin
        cur_weight   = {WEIGHT_W{1'b0}};
        cur_tag_rsv  = {TAG_CNT_W{1'b0}};
        cur_tag_max  = {TAG_CNT_W{1'b0}};
        cur_line_rsv = {LINE_CNT_W{1'b0}};
        cur_line_max = {LINE_CNT_W{1'b0}};
        cur_way_mask = {WAY_MASK_W{1'b0}};
        cur_ent_rsv  = {ENT_CNT_W{1'b0}};
        cur_ent_max  = {ENT_CNT_W{1'b0}};
        for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
            cur_weight   = cur_weight | ({WEIGHT_W{dom_hot_s0[i]}} & regs_d_weight[i*WEIGHT_W+:WEIGHT_W]);
            cur_tag_rsv  = cur_tag_rsv | ({TAG_CNT_W{dom_hot_s0[i]}} & regs_d_tag_rsv[i*TAG_CNT_W+:TAG_CNT_W]);
            cur_tag_max  = cur_tag_max | ({TAG_CNT_W{dom_hot_s0[i]}} & regs_d_tag_max[i*TAG_CNT_W+:TAG_CNT_W]);
            cur_line_rsv = cur_line_rsv | ({LINE_CNT_W{dom_hot_s0[i]}} & regs_d_line_rsv[i*LINE_CNT_W+:LINE_CNT_W]);
            cur_line_max = cur_line_max | ({LINE_CNT_W{dom_hot_s0[i]}} & regs_d_line_max[i*LINE_CNT_W+:LINE_CNT_W]);
            cur_way_mask = cur_way_mask | ({WAY_MASK_W{dom_hot_s0[i]}} & regs_d_way_mask[i*WAY_MASK_W+:WAY_MASK_W]);
            cur_ent_rsv  = cur_ent_rsv | ({ENT_CNT_W{dom_hot_s0[i]}} & regs_d_ent_rsv[i*ENT_CNT_W+:ENT_CNT_W]);
            cur_ent_max  = cur_ent_max | ({ENT_CNT_W{dom_hot_s0[i]}} & regs_d_ent_max[i*ENT_CNT_W+:ENT_CNT_W]);
        end

        cur_win_base = {ADDR_W{1'b0}};
        cur_win_size = {ADDR_W{1'b0}};
        for (i = 0; i < NUM_WINDOWS; i = i + 1) begin
            cur_win_base = cur_win_base | ({ADDR_W{win_hot_s0[i]}} & regs_w_base[i*ADDR_W+:ADDR_W]);
            cur_win_size = cur_win_size | ({ADDR_W{win_hot_s0[i]}} & regs_w_size[i*ADDR_W+:ADDR_W]);
        end

        cur_slot_base      = {ADDR_W{1'b0}};
        cur_slot_rows      = {ROWS_W{1'b0}};
        cur_slot_stride    = {STRIDE_W{1'b0}};
        cur_slot_dim       = {DIM_W{1'b0}};
        cur_slot_fmt       = {FMT_W{1'b0}};
        cur_slot_cacheable = |(slot_hot_s0 & regs_s_cacheable);
        cur_slot_valid     = |(slot_hot_s0 & regs_s_valid);
        cur_slot_update    = |(slot_hot_s0 & regs_s_update);
        cur_slot_state     = |(slot_hot_s0 & regs_s_state);
        for (i = 0; i < NUM_SLOTS; i = i + 1) begin
            cur_slot_base   = cur_slot_base | ({ADDR_W{slot_hot_s0[i]}} & regs_s_base[i*ADDR_W+:ADDR_W]);
            cur_slot_rows   = cur_slot_rows | ({ROWS_W{slot_hot_s0[i]}} & regs_s_rows[i*ROWS_W+:ROWS_W]);
            cur_slot_stride = cur_slot_stride | ({STRIDE_W{slot_hot_s0[i]}} & regs_s_stride[i*STRIDE_W+:STRIDE_W]);
            cur_slot_dim    = cur_slot_dim | ({DIM_W{slot_hot_s0[i]}} & regs_s_dim[i*DIM_W+:DIM_W]);
            cur_slot_fmt    = cur_slot_fmt | ({FMT_W{slot_hot_s0[i]}} & regs_s_fmt[i*FMT_W+:FMT_W]);
        end

        cur_ring      = {ADDR_W{1'b0}};
        cur_cpl       = {ADDR_W{1'b0}};
        cur_log2      = {RING_LOG2_W{1'b0}};
        cur_domain    = {DOMAIN_W{1'b0}};
        cur_oob_fault = |(queue_hot_s0 & regs_q_oob_fault);
        cur_enable    = |(queue_hot_s0 & regs_q_enable);
        cur_busy      = |(queue_hot_s0 & dfetch_q_busy);
        cur_aborting  = |(queue_hot_s0 & queue_aborting);
        cur_head      = {RING_PTR_W{1'b0}};
        cur_tail      = {RING_PTR_W{1'b0}};
        cur_cpl_count = {CPL_COUNT_W{1'b0}};
        cur_status    = {IRQ_W{1'b0}};
        cur_irq_en    = {IRQ_W{1'b0}};
        cur_ring_end  = {END_W{1'b0}};
        cur_cpl_end   = {END_W{1'b0}};
        for (i = 0; i < NUM_QUEUES; i = i + 1) begin
            cur_ring      = cur_ring | ({ADDR_W{queue_hot_s0[i]}} & regs_q_ring_base[i*ADDR_W+:ADDR_W]);
            cur_cpl       = cur_cpl | ({ADDR_W{queue_hot_s0[i]}} & regs_q_cpl_base[i*ADDR_W+:ADDR_W]);
            cur_log2      = cur_log2 | ({RING_LOG2_W{queue_hot_s0[i]}} & regs_q_log2size[i*RING_LOG2_W+:RING_LOG2_W]);
            cur_domain    = cur_domain | ({DOMAIN_W{queue_hot_s0[i]}} & regs_q_domain[i*DOMAIN_W+:DOMAIN_W]);
            cur_head      = cur_head | ({RING_PTR_W{queue_hot_s0[i]}} & dfetch_q_head[i*RING_PTR_W+:RING_PTR_W]);
            cur_tail      = cur_tail | ({RING_PTR_W{queue_hot_s0[i]}} & regs_q_tail[i*RING_PTR_W+:RING_PTR_W]);
            cur_cpl_count = cur_cpl_count | ({CPL_COUNT_W{queue_hot_s0[i]}} & cpl_count[i*CPL_COUNT_W+:CPL_COUNT_W]);
            cur_status    = cur_status | ({IRQ_W{queue_hot_s0[i]}} & irq_status[i*IRQ_W+:IRQ_W]);
            cur_irq_en    = cur_irq_en | ({IRQ_W{queue_hot_s0[i]}} & irq_enable[i*IRQ_W+:IRQ_W]);
            cur_ring_end  = cur_ring_end | ({END_W{queue_hot_s0[i]}} & ring_end[i*END_W+:END_W]);
            cur_cpl_end   = cur_cpl_end | ({END_W{queue_hot_s0[i]}} & cpl_end[i*END_W+:END_W]);
        end
    end

    // Windows of the addressed queue's domain
    reg [2*ADDR_W-1:0] cur_qwin_base;
    reg [2*END_W-1:0]  cur_qwin_end;
    reg                qdom_hot;

    always @* begin
        cur_qwin_base = {2 * ADDR_W{1'b0}};
        cur_qwin_end  = {2 * END_W{1'b0}};
        for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
            qdom_hot      = cur_domain == i[DOMAIN_W-1:0];
            cur_qwin_base = cur_qwin_base | ({2 * ADDR_W{qdom_hot}} & regs_w_base[i*2*ADDR_W+:2*ADDR_W]);
            cur_qwin_end  = cur_qwin_end | ({2 * END_W{qdom_hot}} & win_end[i*2*END_W+:2*END_W]);
        end
    end

    // SLOT_CFG of the addressed slot
    reg [APB_DATA_W-1:0] cur_slot_cfg;

    always @* begin
        cur_slot_cfg                          = {APB_DATA_W{1'b0}};
        cur_slot_cfg[SLOT_CFG_DIM_LSB+:DIM_W] = cur_slot_dim;
        cur_slot_cfg[SLOT_CFG_FMT_LSB+:FMT_W] = cur_slot_fmt;
        cur_slot_cfg[SLOT_CFG_CACHE_BIT]      = cur_slot_cacheable;
        cur_slot_cfg[SLOT_CFG_UPDATE_BIT]     = cur_slot_update;
        cur_slot_cfg[SLOT_CFG_STATE_BIT]      = cur_slot_state;
        cur_slot_cfg[SLOT_CFG_VALID_BIT]      = cur_slot_valid;
    end

    // Read data
    reg [APB_DATA_W-1:0] read_s0;

    always @* begin
        read_s0 = {APB_DATA_W{1'b0}};
        case (sel_s0)
            SEL_ID:            read_s0 = ID_VALUE;
            SEL_IRQ_PENDING:   read_s0[NUM_QUEUES-1:0] = irq;
            SEL_LOG_STATUS: begin
                read_s0[LOG_COUNT_W-1:0] = log_count;
                read_s0[LOG_STATUS_OVERFLOW_LSB +: OVERFLOW_W] = log_overflow;
            end
            SEL_LOG_INFO: begin
                read_s0[CODE_W-1:0] = log_code;
                read_s0[LOG_INFO_QUEUE_LSB +: QUEUE_W] = log_queue;
            end
            SEL_LOG_COOKIE_LO: read_s0 = log_cookie[APB_DATA_W-1:0];
            SEL_LOG_COOKIE_HI: read_s0 = log_cookie[COOKIE_W-1:APB_DATA_W];
            SEL_LOG_DETAIL_LO: read_s0 = log_detail[APB_DATA_W-1:0];
            SEL_LOG_DETAIL_HI: read_s0 = log_detail[DETAIL_W-1:APB_DATA_W];
            SEL_WEIGHT:        read_s0[WEIGHT_W-1:0] = cur_weight;
            SEL_TAG_RSV:       read_s0[TAG_CNT_W-1:0] = cur_tag_rsv;
            SEL_TAG_MAX:       read_s0[TAG_CNT_W-1:0] = cur_tag_max;
            SEL_LINE_RSV:      read_s0[LINE_CNT_W-1:0] = cur_line_rsv;
            SEL_LINE_MAX:      read_s0[LINE_CNT_W-1:0] = cur_line_max;
            SEL_WAY_MASK:      read_s0[WAY_MASK_W-1:0] = cur_way_mask;
            SEL_ENT_RSV:       read_s0[ENT_CNT_W-1:0] = cur_ent_rsv;
            SEL_ENT_MAX:       read_s0[ENT_CNT_W-1:0] = cur_ent_max;
            SEL_WIN_BASE_LO:   read_s0 = cur_win_base[APB_DATA_W-1:0];
            SEL_WIN_BASE_HI:   read_s0[HALF_W-1:0] = cur_win_base[ADDR_W-1:APB_DATA_W];
            SEL_WIN_SIZE_LO:   read_s0 = cur_win_size[APB_DATA_W-1:0];
            SEL_WIN_SIZE_HI:   read_s0[HALF_W-1:0] = cur_win_size[ADDR_W-1:APB_DATA_W];
            SEL_SLOT_BASE_LO:  read_s0 = cur_slot_base[APB_DATA_W-1:0];
            SEL_SLOT_BASE_HI:  read_s0[HALF_W-1:0] = cur_slot_base[ADDR_W-1:APB_DATA_W];
            SEL_SLOT_ROWS:     read_s0 = cur_slot_rows;
            SEL_SLOT_STRIDE:   read_s0[STRIDE_W-1:0] = cur_slot_stride;
            SEL_SLOT_CFG:      read_s0 = cur_slot_cfg;
            SEL_RING_LO:       read_s0 = cur_ring[APB_DATA_W-1:0];
            SEL_RING_HI:       read_s0[HALF_W-1:0] = cur_ring[ADDR_W-1:APB_DATA_W];
            SEL_CPL_LO:        read_s0 = cur_cpl[APB_DATA_W-1:0];
            SEL_CPL_HI:        read_s0[HALF_W-1:0] = cur_cpl[ADDR_W-1:APB_DATA_W];
            SEL_QCFG: begin
                read_s0[QCFG_LOG2_LSB +: RING_LOG2_W] = cur_log2;
                read_s0[QCFG_DOMAIN_LSB +: DOMAIN_W]  = cur_domain;
                read_s0[QCFG_OOB_FAULT_BIT]           = cur_oob_fault;
            end
            SEL_QCTRL:         read_s0[QCTRL_ENABLE_BIT] = cur_enable;
            SEL_QSTATUS: begin
                read_s0[QSTATUS_BUSY_BIT]     = cur_busy;
                read_s0[QSTATUS_ABORTING_BIT] = cur_aborting;
            end
            SEL_HEAD:          read_s0[RING_PTR_W-1:0] = cur_head;
            SEL_TAIL:          read_s0[RING_PTR_W-1:0] = cur_tail;
            SEL_CPL_COUNT:     read_s0 = cur_cpl_count;
            SEL_IRQ_STATUS:    read_s0[IRQ_W-1:0] = cur_status;
            SEL_IRQ_ENABLE:    read_s0[IRQ_W-1:0] = cur_irq_en;
            SEL_CACHE_INVAL:   read_s0[NUM_SLOTS-1:0] = regs_s_inval_pending;
            default:           read_s0 = {APB_DATA_W{1'b0}};
        endcase
    end

    // PSTRB merge against the current value
    reg [APB_DATA_W-1:0] strb_mask_s0;

    always @* begin
        for (i = 0; i < STRB_W; i = i + 1) begin
            strb_mask_s0[i*8+:8] = {8{apb_pstrb[i]}};
        end
    end

    wire [APB_DATA_W-1:0] merged_s0 = (read_s0 & ~strb_mask_s0) | (apb_pwdata & strb_mask_s0);
    wire                  lo_half_s0 = (sel_s0 == SEL_WIN_BASE_LO) || (sel_s0 == SEL_WIN_SIZE_LO) ||
                                       (sel_s0 == SEL_SLOT_BASE_LO) || (sel_s0 == SEL_RING_LO) ||
                                       (sel_s0 == SEL_CPL_LO);

    // New value of a 48-bit register pair
    reg [ADDR_W-1:0] wide_cur_s0;

    always @* begin
        case (sel_s0)
            SEL_WIN_BASE_LO, SEL_WIN_BASE_HI:   wide_cur_s0 = cur_win_base;
            SEL_WIN_SIZE_LO, SEL_WIN_SIZE_HI:   wide_cur_s0 = cur_win_size;
            SEL_SLOT_BASE_LO, SEL_SLOT_BASE_HI: wide_cur_s0 = cur_slot_base;
            SEL_RING_LO, SEL_RING_HI:           wide_cur_s0 = cur_ring;
            default:                            wide_cur_s0 = cur_cpl;
        endcase
    end

    wire [ADDR_W-1:0] wide_new_s0 = lo_half_s0 ? {wide_cur_s0[ADDR_W-1:APB_DATA_W], merged_s0}
                                               : {merged_s0[HALF_W-1:0], wide_cur_s0[APB_DATA_W-1:0]};
    wire              win_base_sel_s0 = (sel_s0 == SEL_WIN_BASE_LO) || (sel_s0 == SEL_WIN_BASE_HI);
    wire              slot_base_sel_s0 = (sel_s0 == SEL_SLOT_BASE_LO) || (sel_s0 == SEL_SLOT_BASE_HI);

    // Captured every cycle, so an access whose setup phase fell in reset
    // still sees the reset values of the registers. The slot operands carry
    // the written register's new value, so a write to any slot register is
    // checked against the slot rules as it would leave the slot.
    always @(posedge clk) begin
        access_s1       <= apb_psel && apb_penable;
        sel_s1          <= sel_s0;
        dom_hot_s1      <= dom_hot_s0;
        win_hot_s1      <= win_hot_s0;
        slot_hot_s1     <= slot_hot_s0;
        queue_hot_s1    <= queue_hot_s0;
        write_s1        <= apb_pwrite;
        priv_s1         <= apb_pprot[0];
        read_s1         <= read_s0;
        merged_s1       <= merged_s0;
        strobed_s1      <= apb_pwdata & strb_mask_s0;
        wide_new_s1     <= wide_new_s0;
        win_base_new_s1 <= win_base_sel_s0 ? wide_new_s0 : cur_win_base;
        win_size_new_s1 <= win_base_sel_s0 ? cur_win_size : wide_new_s0;
        ring_s1         <= cur_ring;
        cpl_s1          <= cur_cpl;
        log2_s1         <= cur_log2;
        qwin_base_s1    <= cur_qwin_base;
        qwin_end_s1     <= cur_qwin_end;
        slot_base_s1    <= slot_base_sel_s0 ? wide_new_s0 : cur_slot_base;
        slot_rows_s1    <= (sel_s0 == SEL_SLOT_ROWS) ? merged_s0[ROWS_W-1:0] : cur_slot_rows;
        slot_stride_s1  <= (sel_s0 == SEL_SLOT_STRIDE) ? merged_s0[STRIDE_W-1:0] : cur_slot_stride;
        slot_cfg_s1     <= (sel_s0 == SEL_SLOT_CFG) ? merged_s0 : cur_slot_cfg;
        ring_end_s1     <= cur_ring_end;
        cpl_end_s1      <= cur_cpl_end;
        tag_others_s1   <= tag_rsv_total - {{DOMAIN_W{1'b0}}, cur_tag_rsv};
        line_others_s1  <= line_rsv_total - {{DOMAIN_W{1'b0}}, cur_line_rsv};
        ent_others_s1   <= ent_rsv_total - {{DOMAIN_W{1'b0}}, cur_ent_rsv};
    end
endmodule
