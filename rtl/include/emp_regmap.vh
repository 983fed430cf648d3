// Emplectite-EGR register map. Byte addresses on the 16-bit APB address.
// Included inside module bodies, so there is no include guard.

// Global block
localparam REG_ID = 16'h0000;
localparam REG_IRQ_PENDING = 16'h0008;
localparam REG_LOG_STATUS = 16'h0020;
localparam REG_LOG_INFO = 16'h0024;
localparam REG_LOG_COOKIE_LO = 16'h0028;
localparam REG_LOG_COOKIE_HI = 16'h002C;
localparam REG_LOG_DETAIL_LO = 16'h0030;
localparam REG_LOG_DETAIL_HI = 16'h0034;
localparam REG_LOG_CTRL = 16'h0038;
localparam REG_CACHE_INVAL = 16'h0040;
localparam ID_VALUE = 32'h454D_0100;

// Domain blocks at DOMAIN_BASE + d * DOMAIN_STRIDE
localparam DOMAIN_BASE = 16'h1000;
localparam DOMAIN_STRIDE = 16'h0100;
localparam DREG_WEIGHT = 8'h00;
localparam DREG_TAG_RSV = 8'h04;
localparam DREG_TAG_MAX = 8'h08;
localparam DREG_LINE_RSV = 8'h0C;
localparam DREG_LINE_MAX = 8'h10;
localparam DREG_WAY_MASK = 8'h14;
localparam DREG_ENT_RSV = 8'h18;
localparam DREG_ENT_MAX = 8'h1C;
localparam DREG_WIN_BASE = 8'h20;
localparam DREG_WIN_STRIDE = 8'h10;
localparam WREG_BASE_LO = 8'h00;
localparam WREG_BASE_HI = 8'h04;
localparam WREG_SIZE_LO = 8'h08;
localparam WREG_SIZE_HI = 8'h0C;
localparam DREG_SLOT_BASE = 8'h40;
localparam DREG_SLOT_STRIDE = 8'h20;
localparam SREG_BASE_LO = 8'h00;
localparam SREG_BASE_HI = 8'h04;
localparam SREG_ROWS = 8'h08;
localparam SREG_STRIDE = 8'h0C;
localparam SREG_CFG = 8'h10;

// Queue blocks at QUEUE_BASE + q * QUEUE_STRIDE
localparam QUEUE_BASE = 16'h2000;
localparam QUEUE_STRIDE = 16'h0040;
localparam QREG_RING_LO = 8'h00;
localparam QREG_RING_HI = 8'h04;
localparam QREG_CPL_LO = 8'h08;
localparam QREG_CPL_HI = 8'h0C;
localparam QREG_CFG = 8'h10;
localparam QREG_CTRL = 8'h14;
localparam QREG_STATUS = 8'h18;
localparam QREG_HEAD = 8'h1C;
localparam QREG_TAIL = 8'h20;
localparam QREG_CPL_COUNT = 8'h24;
localparam QREG_IRQ_STATUS = 8'h28;
localparam QREG_IRQ_ENABLE = 8'h2C;

// Field positions
localparam SLOT_CFG_DIM_LSB = 0;
localparam SLOT_CFG_FMT_LSB = 16;
localparam SLOT_CFG_CACHE_BIT = 24;
localparam SLOT_CFG_UPDATE_BIT = 25;
localparam SLOT_CFG_STATE_BIT = 26;
localparam SLOT_CFG_VALID_BIT = 31;
localparam QCFG_LOG2_LSB = 0;
localparam QCFG_DOMAIN_LSB = 8;
localparam QCFG_OOB_FAULT_BIT = 16;
localparam QCTRL_ENABLE_BIT = 0;
localparam QCTRL_ABORT_BIT = 1;
localparam QSTATUS_BUSY_BIT = 0;
localparam QSTATUS_ABORTING_BIT = 1;
localparam QIRQ_CPL_BIT = 0;
localparam QIRQ_ERR_BIT = 1;
localparam QIRQ_ABORT_BIT = 2;
localparam LOG_CTRL_POP_BIT = 0;
localparam LOG_CTRL_CLEAR_BIT = 1;
localparam LOG_DEPTH = 16;

// Reset values
localparam RESET_WEIGHT = 8'd1;
localparam [TAG_CNT_W-1:0] RESET_TAG_MAX = NUM_TAGS;
localparam [LINE_CNT_W-1:0] RESET_LINE_MAX = ROB_LINES;
localparam RESET_WAY_MASK = 4'hF;
localparam [ENT_CNT_W-1:0] RESET_ENT_MAX = NUM_ENTS;
