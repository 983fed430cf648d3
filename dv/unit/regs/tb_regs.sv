// Unit test of emp_regs against a register model written from the interface specification.
module tb_regs;

`include "emp_defs.vh"
`include "emp_regmap.vh"

  localparam int CYCLE_LIMIT = 400000;
  localparam int NQ = NUM_QUEUES;
  localparam int ND = NUM_DOMAINS;
  localparam int NW = NUM_WINDOWS;
  localparam int NS = NUM_SLOTS;
  localparam longint unsigned ADDR_TOP = 64'h1_0000_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic        apb_psel = 1'b0;
  logic        apb_penable = 1'b0;
  logic        apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0]  apb_pstrb = '0;
  logic [2:0]  apb_pprot = '0;
  wire  [31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;

  wire [NQ*ADDR_W-1:0]      regs_q_ring_base;
  wire [NQ*ADDR_W-1:0]      regs_q_cpl_base;
  wire [NQ*RING_LOG2_W-1:0] regs_q_log2size;
  wire [NQ*DOMAIN_W-1:0]    regs_q_domain;
  wire [NQ-1:0]             regs_q_oob_fault;
  wire [NQ-1:0]             regs_q_enable;
  wire [NQ*RING_PTR_W-1:0]  regs_q_tail;
  wire [NQ-1:0]             regs_q_abort;
  wire [ND*WEIGHT_W-1:0]    regs_d_weight;
  wire [ND*TAG_CNT_W-1:0]   regs_d_tag_rsv;
  wire [ND*TAG_CNT_W-1:0]   regs_d_tag_max;
  wire [ND*LINE_CNT_W-1:0]  regs_d_line_rsv;
  wire [ND*LINE_CNT_W-1:0]  regs_d_line_max;
  wire [ND*4-1:0]           regs_d_way_mask;
  wire [ND*ENT_CNT_W-1:0]   regs_d_ent_rsv;
  wire [ND*ENT_CNT_W-1:0]   regs_d_ent_max;
  wire [NW*ADDR_W-1:0]      regs_w_base;
  wire [NW*ADDR_W-1:0]      regs_w_size;
  wire [NS*ADDR_W-1:0]      regs_s_base;
  wire [NS*ROWS_W-1:0]      regs_s_rows;
  wire [NS*STRIDE_W-1:0]    regs_s_stride;
  wire [NS*DIM_W-1:0]       regs_s_dim;
  wire [NS*FMT_W-1:0]       regs_s_fmt;
  wire [NS-1:0]             regs_s_cacheable;
  wire [NS-1:0]             regs_s_valid;
  wire [NS-1:0]             regs_s_update;
  wire [NS-1:0]             regs_s_state;
  wire                      regs_inval_valid;
  logic                     cache_inval_ready = 1'b0;
  wire [SLOT_ID_W-1:0]      regs_inval_slot;
  wire [LINE_ADDR_W-1:0]    regs_inval_first;
  wire [LINE_ADDR_W-1:0]    regs_inval_last;
  logic                     cache_inval_done = 1'b0;
  wire [NS-1:0]             regs_s_inval_pending;
  logic [NQ*RING_PTR_W-1:0] dfetch_q_head = '0;
  logic [NQ-1:0]            dfetch_q_busy = '0;
  logic [NQ-1:0]            abort_q_stop = '0;
  logic [NQ-1:0]            abort_q_done = '0;
  logic                     wr_cpl_valid = 1'b0;
  logic [JSLOT_W-1:0]       wr_cpl_jslot = '0;
  logic [CODE_W-1:0]        wr_cpl_code = '0;
  logic [COOKIE_W-1:0]      wr_cpl_cookie = '0;
  logic [DETAIL_W-1:0]      wr_cpl_detail = '0;
  wire  [NQ-1:0]            irq;

  emp_regs dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_rst_n        (rst_n),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_pstrb        (apb_pstrb),
    .apb_pprot        (apb_pprot),
    .apb_prdata       (apb_prdata),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .regs_q_ring_base (regs_q_ring_base),
    .regs_q_cpl_base  (regs_q_cpl_base),
    .regs_q_log2size  (regs_q_log2size),
    .regs_q_domain    (regs_q_domain),
    .regs_q_oob_fault (regs_q_oob_fault),
    .regs_q_enable    (regs_q_enable),
    .regs_q_tail      (regs_q_tail),
    .regs_q_abort     (regs_q_abort),
    .regs_d_weight    (regs_d_weight),
    .regs_d_tag_rsv   (regs_d_tag_rsv),
    .regs_d_tag_max   (regs_d_tag_max),
    .regs_d_line_rsv  (regs_d_line_rsv),
    .regs_d_line_max  (regs_d_line_max),
    .regs_d_way_mask  (regs_d_way_mask),
    .regs_w_base      (regs_w_base),
    .regs_w_size      (regs_w_size),
    .regs_s_base      (regs_s_base),
    .regs_s_rows      (regs_s_rows),
    .regs_s_stride    (regs_s_stride),
    .regs_s_dim       (regs_s_dim),
    .regs_s_fmt       (regs_s_fmt),
    .regs_s_cacheable (regs_s_cacheable),
    .regs_s_valid     (regs_s_valid),
    .regs_inval_valid (regs_inval_valid),
    .cache_inval_ready(cache_inval_ready),
    .regs_inval_slot  (regs_inval_slot),
    .regs_inval_first (regs_inval_first),
    .regs_inval_last  (regs_inval_last),
    .cache_inval_done (cache_inval_done),
    .regs_s_inval_pending(regs_s_inval_pending),
    .dfetch_q_head    (dfetch_q_head),
    .dfetch_q_busy    (dfetch_q_busy),
    .abort_q_stop     (abort_q_stop),
    .abort_q_done     (abort_q_done),
    .wr_cpl_valid     (wr_cpl_valid),
    .wr_cpl_jslot     (wr_cpl_jslot),
    .wr_cpl_code      (wr_cpl_code),
    .wr_cpl_cookie    (wr_cpl_cookie),
    .wr_cpl_detail    (wr_cpl_detail),
    .irq              (irq),
    .regs_s_update    (regs_s_update),
    .regs_s_state     (regs_s_state),
    .regs_d_ent_rsv   (regs_d_ent_rsv),
    .regs_d_ent_max   (regs_d_ent_max)
  );

  // ------------------------------------------------------------------
  // Register model

  typedef enum int {
    K_NONE, K_ID, K_IRQ_PENDING, K_LOG_STATUS, K_LOG_INFO, K_LOG_COOKIE_LO, K_LOG_COOKIE_HI,
    K_LOG_DETAIL_LO, K_LOG_DETAIL_HI, K_LOG_CTRL, K_CACHE_INVAL,
    K_WEIGHT, K_TAG_RSV, K_TAG_MAX, K_LINE_RSV, K_LINE_MAX, K_WAY_MASK, K_ENT_RSV, K_ENT_MAX,
    K_WIN_BASE_LO, K_WIN_BASE_HI, K_WIN_SIZE_LO, K_WIN_SIZE_HI,
    K_SLOT_BASE_LO, K_SLOT_BASE_HI, K_SLOT_ROWS, K_SLOT_STRIDE, K_SLOT_CFG,
    K_RING_LO, K_RING_HI, K_CPL_LO, K_CPL_HI, K_QCFG, K_QCTRL, K_QSTATUS, K_HEAD, K_TAIL,
    K_CPL_COUNT, K_IRQ_STATUS, K_IRQ_ENABLE
  } kind_e;

  // Why a write was refused, counted so every rule is known to be hit
  typedef enum int {
    R_OK, R_ADDR, R_PRIV, R_FROZEN_DOMAIN, R_FROZEN_QUEUE, R_WEIGHT, R_TAG_RSV_MAX, R_TAG_RSV_SUM,
    R_TAG_MAX_RANGE, R_TAG_MAX_RSV, R_LINE_RSV_MAX, R_LINE_RSV_SUM, R_LINE_MAX_RANGE,
    R_LINE_MAX_RSV, R_ENT_RSV_MAX, R_ENT_RSV_SUM, R_ENT_MAX_RANGE, R_ENT_MAX_RSV, R_ALIGN, R_WIN_END, R_STRIDE,
    R_CFG_DIM, R_CFG_EMPTY, R_CFG_EXTENT, R_CFG_UPD_CACHE, R_CFG_UPD_INT8, R_CFG_UPD_STRIDE,
    R_SLOT_EMPTY, R_SLOT_EXTENT, R_SLOT_UPD_STRIDE, R_EN_LOG2, R_EN_BUSY,
    R_EN_RING, R_EN_CPL, R_TAIL, R_READ_ONLY, R_COUNT
  } reason_e;

  typedef struct {
    kind_e kind;
    int    d;
    int    w;
    int    s;
    int    q;
  } dec_t;

  typedef struct {
    bit [7:0]        code;
    bit [3:0]        queue;
    longint unsigned cookie;
    longint unsigned detail;
  } log_t;

  int unsigned      m_weight[ND], m_tag_rsv[ND], m_tag_max[ND], m_line_rsv[ND], m_line_max[ND], m_way[ND];
  int unsigned      m_ent_rsv[ND], m_ent_max[ND];
  longint unsigned  m_wbase[NW], m_wsize[NW];
  longint unsigned  m_sbase[NS];
  int unsigned      m_srows[NS], m_sstride[NS], m_sdim[NS], m_sfmt[NS];
  bit               m_scache[NS], m_svalid[NS], m_supdate[NS], m_sstate[NS];
  longint unsigned  m_ring[NQ], m_cpl[NQ];
  int unsigned      m_log2[NQ], m_dom[NQ], m_tail[NQ], m_status[NQ], m_irqen[NQ];
  bit               m_oob[NQ], m_en[NQ], m_abort[NQ];
  int unsigned      m_count[NQ];
  log_t             m_log[$];
  int unsigned      m_overflow;
  bit [NS-1:0]      m_inval;
  bit [NS-1:0]      m_pend;
  bit [NS-1:0]      m_again;
  bit               sweeping;
  int               sweep_left;
  int               sweep_slot;
  bit               offer_stale;
  int unsigned      offers_taken;
  int unsigned      offers_checked;
  int unsigned      offers_again;
  int unsigned      offers_waited;
  int unsigned      pend_reads;
  int unsigned      inval_writes;
  int unsigned      inval_slot_writes;
  int unsigned      inval_refused;
  int unsigned      inval_active;
  int unsigned      slot_refused_idle;
  int unsigned      reason_hits[R_COUNT];

  function automatic void model_reset();
    for (int d = 0; d < ND; d++) begin
      m_weight[d] = 1; m_tag_rsv[d] = 0; m_tag_max[d] = 256; m_line_rsv[d] = 0; m_line_max[d] = 512; m_way[d] = 'hF;
      m_ent_rsv[d] = 0; m_ent_max[d] = 128;
    end
    for (int w = 0; w < NW; w++) begin m_wbase[w] = 0; m_wsize[w] = 0; end
    for (int s = 0; s < NS; s++) begin
      m_sbase[s] = 0; m_srows[s] = 0; m_sstride[s] = 0; m_sdim[s] = 0; m_sfmt[s] = 0; m_scache[s] = 0; m_svalid[s] = 0;
      m_supdate[s] = 0; m_sstate[s] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      m_ring[q] = 0; m_cpl[q] = 0; m_log2[q] = 0; m_dom[q] = 0; m_tail[q] = 0; m_status[q] = 0; m_irqen[q] = 0;
      m_oob[q] = 0; m_en[q] = 0; m_abort[q] = 0; m_count[q] = 0;
    end
    m_log.delete();
    m_overflow = 0;
    m_inval = '0;
    m_pend = '0;
    m_again = '0;
    sweeping = 0;
    offer_stale = 0;
  endfunction

  function automatic dec_t decode(bit [15:0] a);
    dec_t r;
    int o;
    r.kind = K_NONE; r.d = 0; r.w = 0; r.s = 0; r.q = 0;
    if (a[1:0] != 0) return r;
    if (a < 16'h1000) begin
      case (a)
        16'h0000: r.kind = K_ID;
        16'h0008: r.kind = K_IRQ_PENDING;
        16'h0020: r.kind = K_LOG_STATUS;
        16'h0024: r.kind = K_LOG_INFO;
        16'h0028: r.kind = K_LOG_COOKIE_LO;
        16'h002C: r.kind = K_LOG_COOKIE_HI;
        16'h0030: r.kind = K_LOG_DETAIL_LO;
        16'h0034: r.kind = K_LOG_DETAIL_HI;
        16'h0038: r.kind = K_LOG_CTRL;
        16'h0040: r.kind = K_CACHE_INVAL;
        default: ;
      endcase
    end else if (a < 16'h1800) begin
      r.d = (a - 16'h1000) / 256;
      o = (a - 16'h1000) % 256;
      if (o < 'h20) begin
        case (o)
          'h00: r.kind = K_WEIGHT;
          'h04: r.kind = K_TAG_RSV;
          'h08: r.kind = K_TAG_MAX;
          'h0C: r.kind = K_LINE_RSV;
          'h10: r.kind = K_LINE_MAX;
          'h14: r.kind = K_WAY_MASK;
          'h18: r.kind = K_ENT_RSV;
          'h1C: r.kind = K_ENT_MAX;
          default: ;
        endcase
      end else if (o < 'h40) begin
        r.w = 2 * r.d + (o - 'h20) / 16;
        case ((o - 'h20) % 16)
          0: r.kind = K_WIN_BASE_LO;
          4: r.kind = K_WIN_BASE_HI;
          8: r.kind = K_WIN_SIZE_LO;
          12: r.kind = K_WIN_SIZE_HI;
          default: ;
        endcase
      end else if (o < 'hC0) begin
        r.s = 4 * r.d + (o - 'h40) / 32;
        case ((o - 'h40) % 32)
          'h00: r.kind = K_SLOT_BASE_LO;
          'h04: r.kind = K_SLOT_BASE_HI;
          'h08: r.kind = K_SLOT_ROWS;
          'h0C: r.kind = K_SLOT_STRIDE;
          'h10: r.kind = K_SLOT_CFG;
          default: ;
        endcase
      end
    end else if (a >= 16'h2000 && a < 16'h2400) begin
      r.q = (a - 16'h2000) / 64;
      case ((a - 16'h2000) % 64)
        'h00: r.kind = K_RING_LO;
        'h04: r.kind = K_RING_HI;
        'h08: r.kind = K_CPL_LO;
        'h0C: r.kind = K_CPL_HI;
        'h10: r.kind = K_QCFG;
        'h14: r.kind = K_QCTRL;
        'h18: r.kind = K_QSTATUS;
        'h1C: r.kind = K_HEAD;
        'h20: r.kind = K_TAIL;
        'h24: r.kind = K_CPL_COUNT;
        'h28: r.kind = K_IRQ_STATUS;
        'h2C: r.kind = K_IRQ_ENABLE;
        default: ;
      endcase
    end
    return r;
  endfunction

  // Inputs the model sees in the current cycle
  function automatic bit aborting(int q);
    return abort_q_stop[q] || m_abort[q];
  endfunction

  function automatic bit q_active(int q);
    return m_en[q] || dfetch_q_busy[q] || aborting(q);
  endfunction

  function automatic bit d_active(int d);
    for (int q = 0; q < NQ; q++) if (q_active(q) && m_dom[q] == d) return 1;
    return 0;
  endfunction

  function automatic bit [NQ-1:0] model_irq();
    bit [NQ-1:0] r;
    for (int q = 0; q < NQ; q++) r[q] = (m_status[q] & m_irqen[q]) != 0;
    return r;
  endfunction

  function automatic bit slot_reg(kind_e k);
    return k inside {K_SLOT_BASE_LO, K_SLOT_BASE_HI, K_SLOT_ROWS, K_SLOT_STRIDE, K_SLOT_CFG};
  endfunction

  function automatic bit [31:0] slot_cfg(int s);
    return m_sdim[s] | (m_sfmt[s] << 16) | (m_scache[s] << 24) | (m_supdate[s] << 25) | (m_sstate[s] << 26) |
           (m_svalid[s] << 31);
  endfunction

  function automatic bit [31:0] model_read(bit [15:0] a);
    dec_t  r = decode(a);
    bit [31:0] v = 0;
    case (r.kind)
      K_ID:            v = 32'h454D_0100;
      K_IRQ_PENDING:   v = model_irq();
      K_LOG_STATUS:    v = (m_overflow << 16) | m_log.size();
      K_LOG_INFO:      if (m_log.size() > 0) v = {20'd0, m_log[0].queue, m_log[0].code};
      K_LOG_COOKIE_LO: if (m_log.size() > 0) v = m_log[0].cookie[31:0];
      K_LOG_COOKIE_HI: if (m_log.size() > 0) v = m_log[0].cookie[63:32];
      K_LOG_DETAIL_LO: if (m_log.size() > 0) v = m_log[0].detail[31:0];
      K_LOG_DETAIL_HI: if (m_log.size() > 0) v = m_log[0].detail[63:32];
      K_CACHE_INVAL:   v = m_pend;
      K_WEIGHT:        v = m_weight[r.d];
      K_TAG_RSV:       v = m_tag_rsv[r.d];
      K_TAG_MAX:       v = m_tag_max[r.d];
      K_LINE_RSV:      v = m_line_rsv[r.d];
      K_LINE_MAX:      v = m_line_max[r.d];
      K_WAY_MASK:      v = m_way[r.d];
      K_ENT_RSV:       v = m_ent_rsv[r.d];
      K_ENT_MAX:       v = m_ent_max[r.d];
      K_WIN_BASE_LO:   v = m_wbase[r.w][31:0];
      K_WIN_BASE_HI:   v = m_wbase[r.w][47:32];
      K_WIN_SIZE_LO:   v = m_wsize[r.w][31:0];
      K_WIN_SIZE_HI:   v = m_wsize[r.w][47:32];
      K_SLOT_BASE_LO:  v = m_sbase[r.s][31:0];
      K_SLOT_BASE_HI:  v = m_sbase[r.s][47:32];
      K_SLOT_ROWS:     v = m_srows[r.s];
      K_SLOT_STRIDE:   v = m_sstride[r.s];
      K_SLOT_CFG:      v = slot_cfg(r.s);
      K_RING_LO:       v = m_ring[r.q][31:0];
      K_RING_HI:       v = m_ring[r.q][47:32];
      K_CPL_LO:        v = m_cpl[r.q][31:0];
      K_CPL_HI:        v = m_cpl[r.q][47:32];
      K_QCFG:          v = m_log2[r.q] | (m_dom[r.q] << 8) | (m_oob[r.q] << 16);
      K_QCTRL:         v = m_en[r.q];
      K_QSTATUS:       v = dfetch_q_busy[r.q] | (aborting(r.q) << 1);
      K_HEAD:          v = dfetch_q_head[r.q*16 +: 16];
      K_TAIL:          v = m_tail[r.q];
      K_CPL_COUNT:     v = m_count[r.q];
      K_IRQ_STATUS:    v = m_status[r.q];
      K_IRQ_ENABLE:    v = m_irqen[r.q];
      default:         v = 0;
    endcase
    return v;
  endfunction

  function automatic bit ring_in_windows(longint unsigned base, longint unsigned len, int d);
    for (int w = 2 * d; w < 2 * d + 2; w++) begin
      if (base >= m_wbase[w] && base + len <= m_wbase[w] + m_wsize[w]) return 1;
    end
    return 0;
  endfunction

  // Pending effects of an accepted write, applied at the clock edge
  typedef struct {
    bit          valid;
    bit [15:0]   addr;
    bit [31:0]   merged;
    bit [31:0]   clear;
  } effect_t;

  // Bytes of a row in a SLOT_CFG value's FORMAT, with the state word of STATE
  function automatic longint unsigned cfg_row_bytes(bit [31:0] cfg);
    longint unsigned row_bytes;
    case (cfg[17:16])
      2'd0:    row_bytes = 4 * cfg[9:0];
      2'd3:    row_bytes = cfg[9:0] + 8;
      default: row_bytes = 2 * cfg[9:0];
    endcase
    return row_bytes + (cfg[26] ? 4 : 0);
  endfunction

  // Lines of a slot's extent as an invalidation offer gives them: the first
  // line alone without rows or row bytes, every line up to the top past 2^48
  function automatic bit [LINE_ADDR_W-1:0] offer_first(int s);
    return m_sbase[s][47:6];
  endfunction

  function automatic bit [LINE_ADDR_W-1:0] offer_last(int s);
    longint unsigned span;
    longint unsigned end_byte;
    span = cfg_row_bytes(m_sdim[s] | (m_sfmt[s] << 16) | (m_sstate[s] << 26));
    if (m_srows[s] == 0 || span == 0) return m_sbase[s][47:6];
    end_byte = m_sbase[s] + longint'(m_srows[s] - 1) * m_sstride[s] + span;
    if (end_byte > ADDR_TOP) return '1;
    return LINE_ADDR_W'((end_byte - 1) >> 6);
  endfunction

  // End of a slot's extent with the DIM, FORMAT and STATE of a SLOT_CFG value,
  // rounded up to a line
  function automatic longint unsigned slot_end(longint unsigned base, int unsigned rows, int unsigned stride,
                                               bit [31:0] cfg);
    longint unsigned last;
    last = base + longint'(rows - 1) * stride + cfg_row_bytes(cfg);
    return (last + 63) & ~64'd63;
  endfunction

  // Rules of a VALID slot, checked on a SLOT_CFG write with VALID set and on a
  // base, rows or stride write to a VALID slot, each with the new values
  function automatic reason_e slot_check(longint unsigned base, int unsigned rows, int unsigned stride,
                                         bit [31:0] cfg, bit on_cfg);
    if (cfg[9:0] % 8 != 0 || cfg[9:0] < 8 || cfg[9:0] > 512) return R_CFG_DIM;
    if (rows == 0 || stride == 0) return on_cfg ? R_CFG_EMPTY : R_SLOT_EMPTY;
    if (slot_end(base, rows, stride, cfg) > ADDR_TOP) return on_cfg ? R_CFG_EXTENT : R_SLOT_EXTENT;
    if (cfg[25] && cfg[24]) return R_CFG_UPD_CACHE;
    if (cfg[25] && cfg[17:16] == 3) return R_CFG_UPD_INT8;
    if (cfg[25] && stride < cfg_row_bytes(cfg)) return on_cfg ? R_CFG_UPD_STRIDE : R_SLOT_UPD_STRIDE;
    return R_OK;
  endfunction

  function automatic reason_e model_check(bit [15:0] a, bit [31:0] data, bit [3:0] strb, bit [2:0] prot,
                                          output bit [31:0] merged);
    dec_t r = decode(a);
    bit [31:0] mask, old;
    longint unsigned nb, ns, sum;
    int unsigned nr, nst;
    bit privileged_reg;
    for (int b = 0; b < 4; b++) mask[8*b +: 8] = strb[b] ? 8'hFF : 8'h00;
    old = model_read(a);
    merged = (old & ~mask) | (data & mask);
    if (r.kind == K_NONE) return R_ADDR;
    privileged_reg = !(r.kind inside {K_TAIL, K_IRQ_STATUS, K_IRQ_ENABLE, K_LOG_CTRL, K_ID, K_IRQ_PENDING,
                                      K_LOG_STATUS, K_LOG_INFO, K_LOG_COOKIE_LO, K_LOG_COOKIE_HI,
                                      K_LOG_DETAIL_LO, K_LOG_DETAIL_HI, K_QSTATUS, K_HEAD, K_CPL_COUNT});
    if (r.kind inside {K_ID, K_IRQ_PENDING, K_LOG_STATUS, K_LOG_INFO, K_LOG_COOKIE_LO, K_LOG_COOKIE_HI,
                       K_LOG_DETAIL_LO, K_LOG_DETAIL_HI, K_QSTATUS, K_HEAD, K_CPL_COUNT}) return R_READ_ONLY;
    if (privileged_reg && !prot[0]) return R_PRIV;
    if (r.kind inside {K_TAG_RSV, K_TAG_MAX, K_LINE_RSV, K_LINE_MAX, K_WAY_MASK, K_ENT_RSV, K_ENT_MAX,
                       K_WIN_BASE_LO, K_WIN_BASE_HI,
                       K_WIN_SIZE_LO, K_WIN_SIZE_HI, K_SLOT_BASE_LO, K_SLOT_BASE_HI, K_SLOT_ROWS,
                       K_SLOT_STRIDE, K_SLOT_CFG} && d_active(r.d)) return R_FROZEN_DOMAIN;
    if (r.kind inside {K_RING_LO, K_RING_HI, K_CPL_LO, K_CPL_HI, K_QCFG} && q_active(r.q)) return R_FROZEN_QUEUE;
    case (r.kind)
      K_WEIGHT: if (merged[7:0] == 0) return R_WEIGHT;
      K_TAG_RSV: begin
        if (merged[8:0] > m_tag_max[r.d]) return R_TAG_RSV_MAX;
        sum = merged[8:0];
        for (int d = 0; d < ND; d++) if (d != r.d) sum += m_tag_rsv[d];
        if (sum > 256 - 33) return R_TAG_RSV_SUM;
      end
      K_TAG_MAX: begin
        if (merged[8:0] < 33 || merged[8:0] > 256) return R_TAG_MAX_RANGE;
        if (m_tag_rsv[r.d] > merged[8:0]) return R_TAG_MAX_RSV;
      end
      K_LINE_RSV: begin
        if (merged[9:0] > m_line_max[r.d]) return R_LINE_RSV_MAX;
        sum = merged[9:0];
        for (int d = 0; d < ND; d++) if (d != r.d) sum += m_line_rsv[d];
        if (sum > 512 - 33) return R_LINE_RSV_SUM;
      end
      K_LINE_MAX: begin
        if (merged[9:0] < 33 || merged[9:0] > 512) return R_LINE_MAX_RANGE;
        if (m_line_rsv[r.d] > merged[9:0]) return R_LINE_MAX_RSV;
      end
      K_ENT_RSV: begin
        if (merged[7:0] > m_ent_max[r.d]) return R_ENT_RSV_MAX;
        sum = merged[7:0];
        for (int d = 0; d < ND; d++) if (d != r.d) sum += m_ent_rsv[d];
        if (sum > 128 - 1) return R_ENT_RSV_SUM;
      end
      K_ENT_MAX: begin
        if (merged[7:0] < 1 || merged[7:0] > 128) return R_ENT_MAX_RANGE;
        if (m_ent_rsv[r.d] > merged[7:0]) return R_ENT_MAX_RSV;
      end
      K_WIN_BASE_LO, K_WIN_BASE_HI, K_WIN_SIZE_LO, K_WIN_SIZE_HI: begin
        nb = m_wbase[r.w];
        ns = m_wsize[r.w];
        case (r.kind)
          K_WIN_BASE_LO: nb = {nb[47:32], merged};
          K_WIN_BASE_HI: nb = {merged[15:0], nb[31:0]};
          K_WIN_SIZE_LO: ns = {ns[47:32], merged};
          default:       ns = {merged[15:0], ns[31:0]};
        endcase
        if ((r.kind == K_WIN_BASE_LO || r.kind == K_WIN_SIZE_LO) && merged[5:0] != 0) return R_ALIGN;
        if (nb + ns > ADDR_TOP) return R_WIN_END;
      end
      K_RING_LO, K_CPL_LO: if (merged[5:0] != 0) return R_ALIGN;
      K_SLOT_BASE_LO, K_SLOT_BASE_HI, K_SLOT_ROWS, K_SLOT_STRIDE: begin
        nb = m_sbase[r.s];
        nr = m_srows[r.s];
        nst = m_sstride[r.s];
        case (r.kind)
          K_SLOT_BASE_LO: nb = {nb[47:32], merged};
          K_SLOT_BASE_HI: nb = {merged[15:0], nb[31:0]};
          K_SLOT_ROWS:    nr = merged;
          default:        nst = merged[19:0];
        endcase
        if (r.kind == K_SLOT_BASE_LO && merged[5:0] != 0) return R_ALIGN;
        if (r.kind == K_SLOT_STRIDE && merged[1:0] != 0) return R_STRIDE;
        if (m_svalid[r.s]) return slot_check(nb, nr, nst, slot_cfg(r.s), 0);
      end
      K_SLOT_CFG: if (merged[31]) return slot_check(m_sbase[r.s], m_srows[r.s], m_sstride[r.s], merged, 1);
      K_QCTRL: begin
        if (!(merged[1] && q_active(r.q)) && merged[0] && !m_en[r.q]) begin
          if (m_log2[r.q] < 1 || m_log2[r.q] > 12) return R_EN_LOG2;
          if (dfetch_q_busy[r.q] || aborting(r.q)) return R_EN_BUSY;
          if (!ring_in_windows(m_ring[r.q], 64 << m_log2[r.q], m_dom[r.q])) return R_EN_RING;
          if (!ring_in_windows(m_cpl[r.q], 16 << m_log2[r.q], m_dom[r.q])) return R_EN_CPL;
        end
      end
      K_TAIL: if (merged >= (32'd1 << m_log2[r.q])) return R_TAIL;
      default: ;
    endcase
    return R_OK;
  endfunction

  // Commit of an accepted write; events of the same cycle are applied after it
  bit          abort_next[NQ];
  bit          log_pop;
  bit          log_clear;
  int unsigned status_clear[NQ];

  function automatic void model_commit(bit [15:0] a, bit [31:0] merged, bit [31:0] data, bit [3:0] strb);
    dec_t r = decode(a);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b +: 8] = strb[b] ? 8'hFF : 8'h00;
    if (r.kind inside {K_SLOT_BASE_LO, K_SLOT_BASE_HI, K_SLOT_ROWS, K_SLOT_STRIDE, K_SLOT_CFG}) begin
      m_inval[r.s] = 1;
      m_pend[r.s] = 1;
      inval_slot_writes++;
    end
    if (r.kind == K_CACHE_INVAL) begin
      m_inval |= data & mask;
      m_pend |= data & mask;
      if ((data & mask) != 0) inval_writes++;
    end
    case (r.kind)
      K_WEIGHT:        m_weight[r.d] = merged[7:0];
      K_TAG_RSV:       m_tag_rsv[r.d] = merged[8:0];
      K_TAG_MAX:       m_tag_max[r.d] = merged[8:0];
      K_LINE_RSV:      m_line_rsv[r.d] = merged[9:0];
      K_LINE_MAX:      m_line_max[r.d] = merged[9:0];
      K_WAY_MASK:      m_way[r.d] = merged[3:0];
      K_ENT_RSV:       m_ent_rsv[r.d] = merged[7:0];
      K_ENT_MAX:       m_ent_max[r.d] = merged[7:0];
      K_WIN_BASE_LO:   m_wbase[r.w][31:0] = merged;
      K_WIN_BASE_HI:   m_wbase[r.w][47:32] = merged[15:0];
      K_WIN_SIZE_LO:   m_wsize[r.w][31:0] = merged;
      K_WIN_SIZE_HI:   m_wsize[r.w][47:32] = merged[15:0];
      K_SLOT_BASE_LO:  m_sbase[r.s][31:0] = merged;
      K_SLOT_BASE_HI:  m_sbase[r.s][47:32] = merged[15:0];
      K_SLOT_ROWS:     m_srows[r.s] = merged;
      K_SLOT_STRIDE:   m_sstride[r.s] = merged[19:0];
      K_SLOT_CFG: begin
        m_sdim[r.s] = merged[9:0]; m_sfmt[r.s] = merged[17:16]; m_scache[r.s] = merged[24]; m_svalid[r.s] = merged[31];
        m_supdate[r.s] = merged[25]; m_sstate[r.s] = merged[26];
      end
      K_RING_LO:       m_ring[r.q][31:0] = merged;
      K_RING_HI:       m_ring[r.q][47:32] = merged[15:0];
      K_CPL_LO:        m_cpl[r.q][31:0] = merged;
      K_CPL_HI:        m_cpl[r.q][47:32] = merged[15:0];
      K_QCFG: begin
        m_log2[r.q] = merged[3:0]; m_dom[r.q] = merged[10:8]; m_oob[r.q] = merged[16];
      end
      K_QCTRL: begin
        if (merged[1] && q_active(r.q)) begin
          if (!aborting(r.q)) begin
            m_en[r.q] = 0;
            abort_next[r.q] = 1;
          end
        end else begin
          if (merged[0] && !m_en[r.q]) m_tail[r.q] = 0;
          m_en[r.q] = merged[0];
        end
      end
      K_TAIL:          m_tail[r.q] = merged[15:0];
      K_IRQ_STATUS:    status_clear[r.q] = data[2:0] & {3{strb[0]}};
      K_IRQ_ENABLE:    m_irqen[r.q] = merged[2:0];
      K_LOG_CTRL: begin
        log_pop = merged[0];
        log_clear = merged[1];
      end
      default: ;
    endcase
  endfunction

  // ------------------------------------------------------------------
  // APB driver and cycle loop

  typedef struct {
    bit        write;
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
    bit [2:0]  prot;
    int        collide;
    int        intent;
    int        gap;
  } op_t;

  localparam int INTENT_NONE = -1;

  localparam int COLLIDE_NONE = 0;
  localparam int COLLIDE_CPL = 1;
  localparam int COLLIDE_ERR = 2;
  localparam int COLLIDE_DONE = 3;

  op_t   ops[$];
  op_t   cur;
  int    apb_state = 0;   // 0 idle, 1 setup, 2 access
  bit    last_done = 0;
  bit    waited = 0;
  bit [31:0] snap_data;
  int    reset_cycles = 0;
  bit    start_on_release = 0;
  bit    events_on = 1;
  int    cycle = 0;
  int    accesses = 0;
  int    refused = 0;
  int    err_rate = 30;
  int    cpl_rate = 20;

  // Abort unit stand-in: stop follows the pulse and holds while busy
  bit [NQ-1:0] busy_hold;

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_regs: %s", msg);
  endtask

  task automatic check_outputs();
    for (int q = 0; q < NQ; q++) begin
      if (regs_q_ring_base[q*ADDR_W +: ADDR_W] != m_ring[q][47:0]) fail($sformatf("ring base q%0d", q));
      if (regs_q_cpl_base[q*ADDR_W +: ADDR_W] != m_cpl[q][47:0]) fail($sformatf("cpl base q%0d", q));
      if (regs_q_log2size[q*4 +: 4] != m_log2[q]) fail($sformatf("log2 q%0d", q));
      if (regs_q_domain[q*3 +: 3] != m_dom[q]) fail($sformatf("domain q%0d", q));
      if (regs_q_oob_fault[q] != m_oob[q]) fail($sformatf("oob q%0d", q));
      if (regs_q_enable[q] != m_en[q]) fail($sformatf("enable q%0d", q));
      if (regs_q_tail[q*16 +: 16] != m_tail[q]) fail($sformatf("tail q%0d", q));
      if (regs_q_abort[q] != m_abort[q]) fail($sformatf("abort pulse q%0d", q));
    end
    for (int d = 0; d < ND; d++) begin
      if (regs_d_weight[d*8 +: 8] != m_weight[d]) fail($sformatf("weight d%0d: %h expected %h", d, regs_d_weight[d*8 +: 8], m_weight[d]));
      if (regs_d_tag_rsv[d*9 +: 9] != m_tag_rsv[d]) fail($sformatf("tag rsv d%0d", d));
      if (regs_d_tag_max[d*9 +: 9] != m_tag_max[d]) fail($sformatf("tag max d%0d", d));
      if (regs_d_line_rsv[d*10 +: 10] != m_line_rsv[d]) fail($sformatf("line rsv d%0d", d));
      if (regs_d_line_max[d*10 +: 10] != m_line_max[d]) fail($sformatf("line max d%0d", d));
      if (regs_d_way_mask[d*4 +: 4] != m_way[d]) fail($sformatf("way mask d%0d", d));
      if (regs_d_ent_rsv[d*8 +: 8] != m_ent_rsv[d]) fail($sformatf("entry rsv d%0d", d));
      if (regs_d_ent_max[d*8 +: 8] != m_ent_max[d]) fail($sformatf("entry max d%0d", d));
    end
    for (int w = 0; w < NW; w++) begin
      if (regs_w_base[w*ADDR_W +: ADDR_W] != m_wbase[w][47:0]) fail($sformatf("window base %0d", w));
      if (regs_w_size[w*ADDR_W +: ADDR_W] != m_wsize[w][47:0]) fail($sformatf("window size %0d", w));
    end
    for (int s = 0; s < NS; s++) begin
      if (regs_s_base[s*ADDR_W +: ADDR_W] != m_sbase[s][47:0]) fail($sformatf("slot base %0d", s));
      if (regs_s_rows[s*32 +: 32] != m_srows[s]) fail($sformatf("slot rows %0d", s));
      if (regs_s_stride[s*20 +: 20] != m_sstride[s]) fail($sformatf("slot stride %0d", s));
      if (regs_s_dim[s*10 +: 10] != m_sdim[s]) fail($sformatf("slot dim %0d", s));
      if (regs_s_fmt[s*2 +: 2] != m_sfmt[s]) fail($sformatf("slot fmt %0d", s));
      if (regs_s_cacheable[s] != m_scache[s]) fail($sformatf("slot cacheable %0d", s));
      if (regs_s_valid[s] != m_svalid[s]) fail($sformatf("slot valid %0d", s));
      if (regs_s_update[s] != m_supdate[s]) fail($sformatf("slot update %0d", s));
      if (regs_s_state[s] != m_sstate[s]) fail($sformatf("slot state %0d", s));
    end
    if (irq !== model_irq()) fail($sformatf("irq %h expected %h", irq, model_irq()));
    if (regs_s_inval_pending !== m_pend)
      fail($sformatf("pending invalidations %h expected %h", regs_s_inval_pending, m_pend));
    if (regs_inval_valid === 1'b1) begin
      if (sweeping) fail("invalidation offer while a sweep runs");
      if (!m_pend[regs_inval_slot]) fail($sformatf("offer of slot %0d, which is not pending", regs_inval_slot));
      if (!offer_stale) begin
        if (regs_inval_first !== offer_first(regs_inval_slot) || regs_inval_last !== offer_last(regs_inval_slot))
          fail($sformatf("offer of slot %0d lines %h to %h, expected %h to %h", regs_inval_slot, regs_inval_first,
                         regs_inval_last, offer_first(regs_inval_slot), offer_last(regs_inval_slot)));
        offers_checked++;
      end
    end else if (regs_inval_valid !== 1'b0) begin
      fail("unknown invalidation offer");
    end
  endtask

  // Cache stand-in. It takes an offer whenever it is idle and ready, which
  // it is at random, and answers with the done pulse some cycles later.
  task automatic cache_stand_in();
    if (!rst_n) begin
      cache_inval_ready = 0;
      cache_inval_done = 0;
      return;
    end
    cache_inval_done = sweeping && sweep_left == 0;
    if (sweeping && sweep_left > 0) sweep_left--;
    cache_inval_ready = !sweeping && $urandom_range(99) < 70;
  endtask

  // Second bits, offers taken and done pulses, after the requests of the cycle
  task automatic model_offers();
    for (int s = 0; s < NS; s++) begin
      if (m_inval[s] && ((regs_inval_valid && regs_inval_slot == s) || (sweeping && sweep_slot == s))) m_again[s] = 1;
    end
    if (regs_inval_valid && m_inval[regs_inval_slot]) offer_stale = 1;
    if (cache_inval_done) begin
      if (m_again[sweep_slot]) offers_again++;
      else m_pend[sweep_slot] = 0;
      m_again[sweep_slot] = 0;
      sweeping = 0;
    end
    if (regs_inval_valid && cache_inval_ready) begin
      if (offer_stale) offers_waited++;
      sweeping = 1;
      sweep_slot = regs_inval_slot;
      sweep_left = ($urandom_range(3) == 0) ? $urandom_range(300) : $urandom_range(12);
      offer_stale = 0;
      offers_taken++;
    end
  endtask

  // Drive inputs for the cycle that starts now
  task automatic drive_events();
    int q;
    cache_stand_in();
    wr_cpl_valid = 0;
    abort_q_done = '0;
    if (!rst_n) begin
      dfetch_q_busy = '0;
      abort_q_stop = '0;
      dfetch_q_head = '0;
      busy_hold = '0;
      return;
    end
    for (q = 0; q < NQ; q++) begin
      // Abort stand-in, one cycle behind the pulse like a registered unit
      if (abort_q_stop[q] && !dfetch_q_busy[q] && !busy_hold[q]) begin
        abort_q_stop[q] = 0;
        abort_q_done[q] = 1;
      end
      if (regs_q_abort[q]) abort_q_stop[q] = 1;
      if (events_on) begin
        if ($urandom_range(99) < 3) dfetch_q_busy[q] = abort_q_stop[q] ? 1'b0 : ~dfetch_q_busy[q];
        if ($urandom_range(99) < 2) dfetch_q_head[q*16 +: 16] = $urandom;
        busy_hold[q] = abort_q_stop[q] && ($urandom_range(3) != 0);
        if ($urandom_range(999) < 2 && !abort_q_stop[q]) abort_q_done[q] = 1;
      end
    end
    if (events_on && $urandom_range(99) < cpl_rate) begin
      wr_cpl_valid = 1;
      wr_cpl_jslot = $urandom;
      wr_cpl_code = ($urandom_range(99) < err_rate) ? 8'($urandom_range(255, 1)) : 8'h00;
      wr_cpl_cookie = {$urandom, $urandom};
      wr_cpl_detail = {$urandom, $urandom};
    end
    if (apb_state == 2 && cur.collide != COLLIDE_NONE) begin
      if (cur.collide == COLLIDE_DONE) begin
        abort_q_done[decode(cur.addr).q] = 1;
      end else begin
        wr_cpl_valid = 1;
        wr_cpl_jslot = {4'(decode(cur.addr).q), 2'($urandom)};
        wr_cpl_code = (cur.collide == COLLIDE_ERR) ? 8'h13 : 8'h00;
        wr_cpl_cookie = {$urandom, $urandom};
        wr_cpl_detail = {$urandom, $urandom};
      end
    end
  endtask

  // Model step for the cycle being sampled; state changes belong to the next edge
  task automatic model_step();
    bit [31:0] merged;
    reason_e why;
    reason_e intent;
    bit [31:0] snap_next;
    for (int q = 0; q < NQ; q++) begin abort_next[q] = 0; status_clear[q] = 0; end
    log_pop = 0;
    log_clear = 0;

    if (!rst_n) begin
      if (apb_pready !== 1'b0) fail("PREADY high in reset");
      if (irq !== '0) fail("irq high in reset");
      if (regs_s_inval_pending !== '0 || regs_inval_valid !== 1'b0) fail("invalidation pending in reset");
      snap_data = model_read(apb_paddr);
      last_done = 0;
      // An access phase that starts in reset has had its wait state when reset ends
      waited = (apb_state == 2);
      return;
    end
    // Only the first access cycle of a slot register write is a wait state
    if (apb_pready !== !(apb_state == 2 && cur.write && slot_reg(decode(cur.addr).kind) && !waited))
      fail($sformatf("PREADY %b in access cycle %0d of %h", apb_pready, waited + 1, apb_paddr));
    waited = (apb_state == 2) && !apb_pready;
    check_outputs();
    m_inval = '0;

    last_done = 0;
    if (apb_psel && apb_penable && apb_pready) begin
      last_done = 1;
      accesses++;
      if (!apb_pwrite) begin
        bit exp_err = decode(apb_paddr).kind == K_NONE;
        if (apb_pslverr !== exp_err) fail($sformatf("read %h PSLVERR %b", apb_paddr, apb_pslverr));
        if (apb_prdata !== snap_data) fail($sformatf("read %h got %h expected %h", apb_paddr, apb_prdata, snap_data));
        if (decode(apb_paddr).kind == K_CACHE_INVAL && apb_prdata != 0) pend_reads++;
      end else begin
        why = model_check(apb_paddr, apb_pwdata, apb_pstrb, apb_pprot, merged);
        reason_hits[why]++;
        if (cur.intent != INTENT_NONE) begin
          intent = reason_e'(cur.intent);
          if (why != intent)
            fail($sformatf("write %h data %h strb %h: model reason %s where the rules give %s", apb_paddr, apb_pwdata,
                           apb_pstrb, why.name(), intent.name()));
        end
        if (why inside {R_SLOT_EMPTY, R_SLOT_EXTENT, R_SLOT_UPD_STRIDE} && !m_pend[decode(apb_paddr).s])
          slot_refused_idle++;
        if (apb_pslverr !== (why != R_OK))
          fail($sformatf("write %h data %h strb %h prot %0d: PSLVERR %b, model reason %s",
                         apb_paddr, apb_pwdata, apb_pstrb, apb_pprot, apb_pslverr, why.name()));
        if (why != R_OK && decode(apb_paddr).kind == K_CACHE_INVAL) inval_refused++;
        if (why == R_OK && decode(apb_paddr).kind == K_CACHE_INVAL && apb_pprot[0] && d_active(1)) inval_active++;
        if (why != R_OK) refused++;
        else model_commit(apb_paddr, merged, apb_pwdata, apb_pstrb);
      end
    end
    snap_next = model_read(apb_paddr);
    model_offers();

    // Events of this cycle, after the write so that they win
    for (int q = 0; q < NQ; q++) begin
      m_status[q] &= ~status_clear[q];
      if (wr_cpl_valid && wr_cpl_jslot[5:2] == q) begin
        m_status[q] |= 1;
        if (wr_cpl_code != 0) m_status[q] |= 2;
        m_count[q]++;
      end
      if (abort_q_done[q]) m_status[q] |= 4;
      m_abort[q] = abort_next[q];
    end
    if (log_pop && m_log.size() > 0) void'(m_log.pop_front());
    if (log_clear) m_overflow = 0;
    if (wr_cpl_valid && wr_cpl_code != 0) begin
      if (m_log.size() < 16) begin
        log_t e;
        e.code = wr_cpl_code; e.queue = wr_cpl_jslot[5:2]; e.cookie = wr_cpl_cookie; e.detail = wr_cpl_detail;
        m_log.push_back(e);
      end else if (m_overflow < 'hFFFF) begin
        m_overflow++;
      end
    end
    snap_data = snap_next;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_regs: watchdog at cycle %0d", cycle);
  end

  // Main loop: drive at the falling edge, sample and step the model before the rising edge
  initial begin
    model_reset();
    forever begin
      @(negedge clk);
      cycle++;
      if (reset_cycles > 0) begin
        rst_n = 0;
        reset_cycles--;
      end else begin
        rst_n = 1;
      end
      if (!rst_n) model_reset();
      // APB phases
      if (apb_state == 2 && last_done) begin
        apb_state = 0;
        apb_psel = 0;
        apb_penable = 0;
      end
      if (apb_state == 1) begin
        apb_state = 2;
        apb_penable = 1;
      end else if (apb_state == 0) begin
        if (ops.size() > 0 && ops[0].gap > 0 && rst_n) ops[0].gap--;
        if (ops.size() > 0 && ops[0].gap == 0 && (!start_on_release || rst_n)) begin
          cur = ops.pop_front();
          apb_state = 1;
          apb_psel = 1;
          apb_penable = 0;
          apb_pwrite = cur.write;
          apb_paddr = cur.addr;
          apb_pwdata = cur.data;
          apb_pstrb = cur.strb;
          apb_pprot = cur.prot;
          start_on_release = 0;
        end else begin
          apb_psel = 0;
          apb_penable = 0;
          apb_paddr = $urandom;
          apb_pwdata = $urandom;
          apb_pwrite = $urandom;
        end
      end
      drive_events();
      #1;
      model_step();
    end
  end

  // ------------------------------------------------------------------
  // Stimulus

  function automatic bit [15:0] addr_of(kind_e k, int idx);
    int d = idx % ND;
    case (k)
      K_ID:            return 16'h0000;
      K_IRQ_PENDING:   return 16'h0008;
      K_LOG_STATUS:    return 16'h0020;
      K_LOG_INFO:      return 16'h0024;
      K_LOG_COOKIE_LO: return 16'h0028;
      K_LOG_COOKIE_HI: return 16'h002C;
      K_LOG_DETAIL_LO: return 16'h0030;
      K_LOG_DETAIL_HI: return 16'h0034;
      K_LOG_CTRL:      return 16'h0038;
      K_CACHE_INVAL:   return 16'h0040;
      K_WEIGHT:        return 16'h1000 + d * 256 + 'h00;
      K_TAG_RSV:       return 16'h1000 + d * 256 + 'h04;
      K_TAG_MAX:       return 16'h1000 + d * 256 + 'h08;
      K_LINE_RSV:      return 16'h1000 + d * 256 + 'h0C;
      K_LINE_MAX:      return 16'h1000 + d * 256 + 'h10;
      K_WAY_MASK:      return 16'h1000 + d * 256 + 'h14;
      K_ENT_RSV:       return 16'h1000 + d * 256 + 'h18;
      K_ENT_MAX:       return 16'h1000 + d * 256 + 'h1C;
      K_WIN_BASE_LO:   return 16'h1000 + (idx % NW) / 2 * 256 + 'h20 + (idx % 2) * 16;
      K_WIN_BASE_HI:   return 16'h1000 + (idx % NW) / 2 * 256 + 'h24 + (idx % 2) * 16;
      K_WIN_SIZE_LO:   return 16'h1000 + (idx % NW) / 2 * 256 + 'h28 + (idx % 2) * 16;
      K_WIN_SIZE_HI:   return 16'h1000 + (idx % NW) / 2 * 256 + 'h2C + (idx % 2) * 16;
      K_SLOT_BASE_LO:  return 16'h1000 + (idx % NS) / 4 * 256 + 'h40 + (idx % 4) * 32;
      K_SLOT_BASE_HI:  return 16'h1000 + (idx % NS) / 4 * 256 + 'h44 + (idx % 4) * 32;
      K_SLOT_ROWS:     return 16'h1000 + (idx % NS) / 4 * 256 + 'h48 + (idx % 4) * 32;
      K_SLOT_STRIDE:   return 16'h1000 + (idx % NS) / 4 * 256 + 'h4C + (idx % 4) * 32;
      K_SLOT_CFG:      return 16'h1000 + (idx % NS) / 4 * 256 + 'h50 + (idx % 4) * 32;
      K_RING_LO:       return 16'h2000 + (idx % NQ) * 64 + 'h00;
      K_RING_HI:       return 16'h2000 + (idx % NQ) * 64 + 'h04;
      K_CPL_LO:        return 16'h2000 + (idx % NQ) * 64 + 'h08;
      K_CPL_HI:        return 16'h2000 + (idx % NQ) * 64 + 'h0C;
      K_QCFG:          return 16'h2000 + (idx % NQ) * 64 + 'h10;
      K_QCTRL:         return 16'h2000 + (idx % NQ) * 64 + 'h14;
      K_QSTATUS:       return 16'h2000 + (idx % NQ) * 64 + 'h18;
      K_HEAD:          return 16'h2000 + (idx % NQ) * 64 + 'h1C;
      K_TAIL:          return 16'h2000 + (idx % NQ) * 64 + 'h20;
      K_CPL_COUNT:     return 16'h2000 + (idx % NQ) * 64 + 'h24;
      K_IRQ_STATUS:    return 16'h2000 + (idx % NQ) * 64 + 'h28;
      K_IRQ_ENABLE:    return 16'h2000 + (idx % NQ) * 64 + 'h2C;
      default:         return 16'h0004;
    endcase
  endfunction

  task automatic push_op(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                         bit [2:0] prot = 3'b001, int collide = COLLIDE_NONE);
    op_t o;
    o.write = write; o.addr = addr; o.data = data; o.strb = strb; o.prot = prot; o.collide = collide;
    o.intent = INTENT_NONE;
    o.gap = 0;
    ops.push_back(o);
  endtask

  task automatic wr(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit [2:0] prot = 3'b001,
                    int collide = COLLIDE_NONE);
    push_op(1, addr, data, strb, prot, collide);
  endtask

  // A privileged write whose outcome the rules give, checked against the
  // model's, after gap idle bus cycles
  task automatic wr_rule(bit [15:0] addr, bit [31:0] data, reason_e why, bit [3:0] strb = 4'hF, int gap = 0);
    push_op(1, addr, data, strb);
    ops[$].intent = why;
    ops[$].gap = gap;
  endtask

  task automatic rd(bit [15:0] addr);
    push_op(0, addr, 0);
  endtask

  task automatic drain();
    int guard = 0;
    while (ops.size() > 0 || apb_state != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) fail("APB queue stuck");
    end
    @(posedge clk);
  endtask

  // Drain, then wait until no slot is pending, so that a refused slot write
  // that started an invalidation would show
  task automatic wait_inval_idle();
    int guard = 0;
    drain();
    while (m_pend != '0 || sweeping) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) fail("invalidations stuck");
    end
  endtask

  task automatic read_all();
    for (int k = K_ID; k <= K_IRQ_ENABLE; k++) begin
      int n = (k >= K_RING_LO) ? NQ : (k >= K_SLOT_BASE_LO) ? NS : (k >= K_WIN_BASE_LO) ? NW : (k >= K_WEIGHT) ? ND : 1;
      for (int i = 0; i < n; i++) rd(addr_of(kind_e'(k), i));
    end
  endtask

  // A value near the interesting edges of a register
  function automatic bit [31:0] pick_data(kind_e k, int idx);
    int r = $urandom_range(99);
    int d = idx % ND;
    case (k)
      K_WEIGHT:   return (r < 20) ? 0 : $urandom_range(255);
      K_TAG_RSV:  return (r < 50) ? $urandom_range(40) : $urandom_range(511);
      K_TAG_MAX:  return (r < 30) ? $urandom_range(40, 25) : (r < 60) ? $urandom_range(260, 250) : $urandom_range(511);
      K_LINE_RSV: return (r < 50) ? $urandom_range(80) : $urandom_range(1023);
      K_LINE_MAX: return (r < 30) ? $urandom_range(40, 25) : (r < 60) ? $urandom_range(515, 505) : $urandom_range(1023);
      K_ENT_RSV:  return (r < 50) ? $urandom_range(20) : $urandom_range(255);
      K_ENT_MAX:  return (r < 30) ? $urandom_range(3) : (r < 60) ? $urandom_range(130, 120) : $urandom_range(255);
      K_WIN_BASE_LO, K_WIN_SIZE_LO, K_SLOT_BASE_LO, K_RING_LO, K_CPL_LO:
        return (r < 20) ? $urandom : ($urandom & 32'hFFFF_FFC0);
      K_WIN_BASE_HI, K_WIN_SIZE_HI: return (r < 30) ? 32'h0000_FFFF : (r < 50) ? $urandom : $urandom_range(3);
      K_SLOT_STRIDE: return (r < 20) ? $urandom : (r < 30) ? 0 : ($urandom_range(4096) * 4);
      K_SLOT_ROWS:   return (r < 20) ? 0 : $urandom;
      K_SLOT_CFG:    return (r < 50) ? ($urandom_range(64) * 8 | ($urandom_range(3) << 16) | (1 << 31) |
                                        (($urandom_range(3) == 0) ? ($urandom_range(7) << 24) : 0))
                                     : $urandom;
      K_QCFG:        return $urandom_range(15) | ($urandom_range(7) << 8) | ($urandom_range(1) << 16) |
                            ((r < 20) ? $urandom & 32'hFFFE_F8F0 : 0);
      K_QCTRL:       return (r < 60) ? 1 : (r < 80) ? 0 : (r < 90) ? 2 : 3;
      K_TAIL:        return (r < 70) ? $urandom_range(9) : $urandom;
      K_IRQ_STATUS, K_IRQ_ENABLE, K_LOG_CTRL: return (r < 50) ? $urandom_range(7) : $urandom;
      default:       return $urandom;
    endcase
  endfunction

  // A slot register value that often keeps a slot VALID and often takes it
  // near or past 2^48
  function automatic bit [31:0] slot_data(kind_e k);
    int r = $urandom_range(99);
    case (k)
      K_SLOT_BASE_LO: return (r < 10) ? $urandom : (r < 40) ? (32'hFFFF_FFC0 - 64 * $urandom_range(64)) :
                             ($urandom & 32'hFFFF_FFC0);
      K_SLOT_BASE_HI: return (r < 40) ? 32'h0000_FFFF : (r < 70) ? $urandom_range(16'hFFFF, 16'hFFF0) :
                             $urandom_range(255);
      K_SLOT_ROWS:    return (r < 10) ? 0 : (r < 60) ? $urandom_range(256, 1) : (r < 90) ? $urandom_range(1 << 20, 1) :
                             $urandom;
      K_SLOT_STRIDE:  return (r < 10) ? 0 : (r < 15) ? $urandom : (r < 70) ? 4 * $urandom_range(512, 1) :
                             4 * $urandom_range(18'h3FFFF, 1);
      default:        return (r < 80) ? ((1 << 31) | 8 * $urandom_range(64, 1) | ($urandom_range(3) << 16) |
                                         (($urandom_range(3) == 0) ? (1 << 25) : 0) |
                                         (($urandom_range(3) == 0) ? (1 << 26) : 0) |
                                         (($urandom_range(9) == 0) ? (1 << 24) : 0))
                                      : $urandom;
    endcase
  endfunction

  // Slot register writes with every domain idle, most of them to the four
  // slots of domain 6 so that writes often meet an offer of their own slot
  task automatic random_slot_ops(int n);
    for (int i = 0; i < n; i++) begin
      kind_e k = kind_e'($urandom_range(K_SLOT_CFG, K_SLOT_BASE_LO));
      int s = ($urandom_range(3) == 0) ? $urandom_range(NS - 1) : 24 + $urandom_range(3);
      if ($urandom_range(9) == 0) rd(addr_of(k, s));
      else wr(addr_of(k, s), slot_data(k), ($urandom_range(4) == 0) ? 4'($urandom) : 4'hF);
    end
  endtask

  // Configure a domain with two windows and its queues with rings inside them
  task automatic setup_domain(int d, int q);
    longint unsigned base = (longint'(d) << 32) + 64'h10_0000;
    wr(addr_of(K_WIN_BASE_LO, 2 * d), base[31:0]);
    wr(addr_of(K_WIN_BASE_HI, 2 * d), base[47:32]);
    wr(addr_of(K_WIN_SIZE_LO, 2 * d), 32'h0010_0000);
    wr(addr_of(K_WIN_BASE_LO, 2 * d + 1), base[31:0] + 32'h0100_0000);
    wr(addr_of(K_WIN_BASE_HI, 2 * d + 1), base[47:32]);
    wr(addr_of(K_WIN_SIZE_LO, 2 * d + 1), 32'h0000_4000);
    wr(addr_of(K_QCFG, q), 4 | (d << 8));
    wr(addr_of(K_RING_LO, q), base[31:0] + 32'h1000 * (q + 1));
    wr(addr_of(K_RING_HI, q), base[47:32]);
    wr(addr_of(K_CPL_LO, q), base[31:0] + 32'h0100_0000 + 32'h100 * q);
    wr(addr_of(K_CPL_HI, q), base[47:32]);
  endtask

  task automatic random_ops(int n, int bias_queue);
    for (int i = 0; i < n; i++) begin
      int r = $urandom_range(99);
      kind_e k;
      int idx;
      bit write;
      bit [15:0] a;
      if (r < 4) begin
        a = $urandom;
        if ($urandom_range(1)) a = addr_of(kind_e'($urandom_range(K_IRQ_ENABLE, K_ID)), $urandom) + $urandom_range(3);
        push_op($urandom_range(1), a, $urandom, $urandom, $urandom);
        continue;
      end
      k = kind_e'($urandom_range(K_IRQ_ENABLE, K_ID));
      if (r < 40 && bias_queue) k = kind_e'($urandom_range(K_IRQ_ENABLE, K_RING_LO));
      idx = $urandom_range(63);
      write = $urandom_range(99) < 65;
      if (write) begin
        int c = COLLIDE_NONE;
        if (k == K_IRQ_STATUS && $urandom_range(1)) c = $urandom_range(COLLIDE_DONE, COLLIDE_CPL);
        if (k == K_LOG_CTRL && $urandom_range(1)) c = COLLIDE_ERR;
        wr(addr_of(k, idx), pick_data(k, idx), ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF,
           ($urandom_range(9) == 0) ? 3'($urandom & 6) : 3'($urandom | 1), c);
      end else begin
        rd(addr_of(k, idx));
      end
    end
  endtask

  task automatic do_reset(int n, bit access_at_release);
    reset_cycles = n;
    start_on_release = access_at_release;
    @(posedge clk);
  endtask

  localparam bit [15:0] bad_addrs[16] = '{16'h0001, 16'h0004, 16'h000C, 16'h003C, 16'h0FFC, 16'h1054,
                                           16'h10DC, 16'h1062, 16'h10C0, 16'h17FC, 16'h1800, 16'h2030,
                                           16'h203C, 16'h2402, 16'h2400, 16'hFFFC};

  initial begin
    int seed = 1;
    if ($value$plusargs("seed=%d", seed)) ;
    void'($urandom(seed));
    reset_cycles = 3;
    events_on = 0;
    repeat (5) @(posedge clk);

    // Reset values, then unprivileged writes to every register
    read_all();
    for (int k = K_ID; k <= K_IRQ_ENABLE; k++) wr(addr_of(kind_e'(k), 3), 32'h0, 4'hF, 3'b000);
    drain();
    read_all();
    drain();

    // Unaligned and unlisted addresses
    for (int i = 0; i < $size(bad_addrs); i++) begin
      rd(bad_addrs[i]);
      wr(bad_addrs[i], 32'hFFFF_FFFF);
    end
    drain();

    // Quota rules, in order: maxima before reservations
    wr(addr_of(K_TAG_MAX, 0), 32);
    wr(addr_of(K_TAG_MAX, 0), 257);
    wr(addr_of(K_TAG_MAX, 0), 33);
    wr(addr_of(K_TAG_RSV, 0), 34);
    wr(addr_of(K_TAG_RSV, 0), 33);
    wr(addr_of(K_TAG_MAX, 0), 32 | 32'hFFFF_FE00);
    wr(addr_of(K_TAG_MAX, 0), 40);
    wr(addr_of(K_TAG_RSV, 0), 38);
    wr(addr_of(K_TAG_MAX, 0), 36);
    wr(addr_of(K_TAG_RSV, 0), 33);
    // Reservations may sum to 256 - 33 = 223 tags and 512 - 33 = 479 lines
    for (int d = 1; d < ND - 1; d++) wr(addr_of(K_TAG_RSV, d), 33);
    wr(addr_of(K_TAG_RSV, 7), 223 - 33 * 6 + 1);
    wr(addr_of(K_TAG_RSV, 7), 223 - 33 * 6);
    wr(addr_of(K_TAG_RSV, 6), 34);
    wr(addr_of(K_TAG_RSV, 6), 32);
    wr(addr_of(K_TAG_RSV, 7), 223 - 33 * 6 + 1);
    wr(addr_of(K_LINE_MAX, 1), 32);
    wr(addr_of(K_LINE_MAX, 1), 513);
    wr(addr_of(K_LINE_MAX, 1), 33);
    wr(addr_of(K_LINE_RSV, 1), 34);
    wr(addr_of(K_LINE_RSV, 1), 33);
    wr(addr_of(K_LINE_MAX, 1), 32);
    wr(addr_of(K_LINE_MAX, 1), 60);
    wr(addr_of(K_LINE_RSV, 1), 50);
    wr(addr_of(K_LINE_MAX, 1), 40);
    wr(addr_of(K_LINE_RSV, 1), 33);
    for (int d = 2; d < ND - 1; d++) wr(addr_of(K_LINE_RSV, d), 79);
    wr(addr_of(K_LINE_RSV, 0), 479 - 33 - 79 * 5 + 1);
    wr(addr_of(K_LINE_RSV, 0), 479 - 33 - 79 * 5);
    wr(addr_of(K_LINE_RSV, 7), 1);
    wr(addr_of(K_LINE_RSV, 0), 479 - 33 - 79 * 5 - 1);
    wr(addr_of(K_LINE_RSV, 7), 1);
    // Update table entries: maxima of 1 to 128, reservations summing to at most 127
    wr(addr_of(K_ENT_MAX, 0), 0);
    wr(addr_of(K_ENT_MAX, 0), 129);
    wr(addr_of(K_ENT_MAX, 0), 32'h0000_0180, 4'b0001);
    wr(addr_of(K_ENT_MAX, 0), 1);
    wr(addr_of(K_ENT_RSV, 0), 2);
    wr(addr_of(K_ENT_RSV, 0), 1);
    wr(addr_of(K_ENT_MAX, 0), 0);
    wr(addr_of(K_ENT_MAX, 0), 20);
    wr(addr_of(K_ENT_RSV, 0), 16);
    wr(addr_of(K_ENT_MAX, 0), 15);
    wr(addr_of(K_ENT_MAX, 0), 32'hFFFF_FF10);
    for (int d = 1; d < ND - 1; d++) wr(addr_of(K_ENT_RSV, d), 16);
    wr(addr_of(K_ENT_RSV, 7), 16);
    wr(addr_of(K_ENT_RSV, 7), 15);
    wr(addr_of(K_ENT_RSV, 6), 17);
    wr(addr_of(K_ENT_RSV, 6), 15);
    wr(addr_of(K_ENT_RSV, 7), 16);
    wr(addr_of(K_ENT_RSV, 7), 32'h0000_0100);
    read_all();
    wr(addr_of(K_WEIGHT, 2), 0);
    wr(addr_of(K_WEIGHT, 2), 32'h0000_0100);
    wr(addr_of(K_WEIGHT, 2), 32'h0000_0300, 4'b0010);
    wr(addr_of(K_WEIGHT, 2), 32'h0000_0007);
    // Window end and alignment
    wr(addr_of(K_WIN_BASE_HI, 5), 32'h0000_FFFF);
    wr(addr_of(K_WIN_SIZE_HI, 5), 32'h0000_0001);
    wr(addr_of(K_WIN_SIZE_LO, 5), 32'h0000_0040);
    wr(addr_of(K_WIN_BASE_LO, 5), 32'hFFFF_FFC0);
    wr(addr_of(K_WIN_BASE_LO, 5), 32'hFFFF_FFC0);
    wr(addr_of(K_WIN_SIZE_LO, 5), 32'h0000_0080);
    wr(addr_of(K_WIN_BASE_LO, 5), 32'h0000_0020);
    wr(addr_of(K_WIN_BASE_LO, 5), 32'h0000_1000, 4'b0010);
    // Slots
    wr(addr_of(K_SLOT_CFG, 9), 32'h8000_0040);
    wr(addr_of(K_SLOT_ROWS, 9), 100);
    wr(addr_of(K_SLOT_CFG, 9), 32'h8000_0040);
    wr(addr_of(K_SLOT_STRIDE, 9), 130);
    wr(addr_of(K_SLOT_STRIDE, 9), 32'hFFF0_0080);
    wr(addr_of(K_SLOT_CFG, 9), 32'h8000_0044);
    wr(addr_of(K_SLOT_CFG, 9), 32'h8000_0000);
    wr(addr_of(K_SLOT_CFG, 9), 32'h8000_0208);
    wr(addr_of(K_SLOT_CFG, 9), 32'h8000_0200);
    wr(addr_of(K_SLOT_CFG, 9), 32'h0000_0007);
    wr(addr_of(K_SLOT_CFG, 9), 32'h8103_0008);
    wr(addr_of(K_SLOT_BASE_LO, 9), 32'h0000_0004);
    wr(addr_of(K_SLOT_BASE_LO, 9), 32'h0000_1000);
    drain();

    // Slot extents at and past 2^48. Slot 13 sits 4 KB below the top, so
    // three FP32 rows of 512 at a stride of 1 KB end exactly on 2^48.
    wr(addr_of(K_SLOT_BASE_HI, 13), 32'h0000_FFFF);
    wr(addr_of(K_SLOT_BASE_LO, 13), 32'hFFFF_F000);
    wr(addr_of(K_SLOT_ROWS, 13), 3);
    wr(addr_of(K_SLOT_STRIDE, 13), 1024);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8000_0200);
    // One stride step more, refused while VALID is set and then by SLOT_CFG
    wr_rule(addr_of(K_SLOT_STRIDE, 13), 1028, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_CFG, 13), 32'h0000_0200, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 13), 1028, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 13), 32'h8000_0200, R_CFG_EXTENT);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8001_0200);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8003_01F8);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8003_0200);
    wr(addr_of(K_SLOT_CFG, 13), 32'h0000_0200);
    wr(addr_of(K_SLOT_ROWS, 13), 1);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8000_0200);
    // Two rows end on 2^48 at a stride of 2 KB, and 4 bytes past it at the
    // next legal stride, which is the smallest overshoot the alignment allows
    wr(addr_of(K_SLOT_ROWS, 13), 2);
    wr(addr_of(K_SLOT_STRIDE, 13), 2048);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8000_0200);
    wr_rule(addr_of(K_SLOT_STRIDE, 13), 2052, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_CFG, 13), 32'h0000_0200, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 13), 2052, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 13), 32'h8000_0200, R_CFG_EXTENT);
    // The state word counts in the extent: 2,048 + 4 bytes pass 2^48
    wr(addr_of(K_SLOT_STRIDE, 13), 2048);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8400_0200);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8600_0200);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8400_01F8);
    wr(addr_of(K_SLOT_CFG, 13), 32'h8600_01F8);
    rd(addr_of(K_SLOT_CFG, 13));
    // Update slots: no CACHEABLE, no INT8, and a stride covering the row
    // and its state word
    wr(addr_of(K_SLOT_ROWS, 10), 100);
    wr(addr_of(K_SLOT_STRIDE, 10), 64);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8200_0010);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8600_0010);
    wr(addr_of(K_SLOT_STRIDE, 10), 68);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8600_0010);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8700_0010);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8203_0010);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8303_0010);
    wr(addr_of(K_SLOT_CFG, 10), 32'h0703_0010);
    rd(addr_of(K_SLOT_CFG, 10));
    wr(addr_of(K_SLOT_CFG, 10), 32'h8503_0010);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8602_0020);
    wr_rule(addr_of(K_SLOT_STRIDE, 10), 64, R_SLOT_UPD_STRIDE);
    wr_rule(addr_of(K_SLOT_CFG, 10), 32'h0602_0020, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 10), 64, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 10), 32'h8602_0020, R_CFG_UPD_STRIDE);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8601_0010);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8202_0020);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8200_0020);
    wr(addr_of(K_SLOT_CFG, 10), 32'h8200_0010, 4'b1000);
    rd(addr_of(K_SLOT_CFG, 10));
    // Products that need the high half of the row count
    wr(addr_of(K_SLOT_BASE_HI, 14), 32'h0000_0000);
    wr(addr_of(K_SLOT_BASE_LO, 14), 32'h0000_0000);
    wr(addr_of(K_SLOT_STRIDE, 14), 32'h000F_FFFC);
    wr(addr_of(K_SLOT_ROWS, 14), 32'h1000_0401);
    wr_rule(addr_of(K_SLOT_CFG, 14), 32'h8000_0200, R_OK);
    // 4 KB higher the extent ends 2 KB past 2^48
    wr_rule(addr_of(K_SLOT_BASE_LO, 14), 32'h0000_1000, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_CFG, 14), 32'h0000_0200, R_OK);
    wr_rule(addr_of(K_SLOT_BASE_LO, 14), 32'h0000_1000, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 14), 32'h8000_0200, R_CFG_EXTENT);
    wr(addr_of(K_SLOT_CFG, 14), 32'h8002_0200);
    wr(addr_of(K_SLOT_ROWS, 14), 32'hFFFF_FFFF);
    wr(addr_of(K_SLOT_CFG, 14), 32'h8000_0008);
    wr(addr_of(K_SLOT_ROWS, 14), 32'h0001_0000);
    wr_rule(addr_of(K_SLOT_CFG, 14), 32'h8000_0008, R_OK);
    wr_rule(addr_of(K_SLOT_ROWS, 14), 32'hFFFF_FFFF, R_SLOT_EXTENT);
    drain();

    // Base, rows and stride writes to a VALID slot meet the SLOT_CFG rules
    // on their merged value. Slot 0 is moved to 640 bytes past 2^48 by its
    // high half and then its low half, and is refused at the second.
    wr(addr_of(K_SLOT_BASE_LO, 0), 32'h0000_0000);
    wr(addr_of(K_SLOT_BASE_HI, 0), 32'h0000_0010);
    wr(addr_of(K_SLOT_ROWS, 0), 20);
    wr(addr_of(K_SLOT_STRIDE, 0), 64);
    wr_rule(addr_of(K_SLOT_CFG, 0), 32'h8000_0010, R_OK);
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_BASE_HI, 0), 32'h0000_FFFF, R_OK);
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_BASE_LO, 0), 32'hFFFF_FD80, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_BASE_LO, 0), 32'hFFFF_FB40, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_BASE_LO, 0), 32'hFFFF_FB00, R_OK);
    wr_rule(addr_of(K_SLOT_BASE_LO, 0), 32'h0000_0040, R_SLOT_EXTENT, 4'b0001);
    wr_rule(addr_of(K_SLOT_BASE_LO, 0), 32'h0000_0000, R_OK, 4'b0010);
    rd(addr_of(K_SLOT_BASE_LO, 0));
    // The same move low half first
    wr(addr_of(K_SLOT_BASE_LO, 21), 32'h0000_0000);
    wr(addr_of(K_SLOT_BASE_HI, 21), 32'h0000_0010);
    wr(addr_of(K_SLOT_ROWS, 21), 20);
    wr(addr_of(K_SLOT_STRIDE, 21), 64);
    wr_rule(addr_of(K_SLOT_CFG, 21), 32'h8000_0010, R_OK);
    wr_rule(addr_of(K_SLOT_BASE_LO, 21), 32'hFFFF_FD80, R_OK);
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_BASE_HI, 21), 32'h0000_FFFF, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_BASE_HI, 21), 32'h0000_FFFE, R_OK);
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_BASE_HI, 21), 32'h0000_00FF, R_SLOT_EXTENT, 4'b0001);
    wr_rule(addr_of(K_SLOT_BASE_HI, 21), 32'hFFFF_0000, R_OK, 4'b1100);
    wr_rule(addr_of(K_SLOT_BASE_HI, 21), 32'h0001_0000, R_OK);
    rd(addr_of(K_SLOT_BASE_HI, 21));
    // Without VALID the registers take any value, and SLOT_CFG checks them
    wr_rule(addr_of(K_SLOT_CFG, 21), 32'h0000_0010, R_OK);
    wr_rule(addr_of(K_SLOT_ROWS, 21), 0, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 21), 0, R_OK);
    wr_rule(addr_of(K_SLOT_BASE_HI, 21), 32'h0000_FFFF, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 21), 32'h8000_0010, R_CFG_EMPTY);
    wr_rule(addr_of(K_SLOT_ROWS, 21), 20, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 21), 64, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 21), 32'h8000_0010, R_CFG_EXTENT);
    wr_rule(addr_of(K_SLOT_BASE_LO, 21), 32'hFFFF_FB00, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 21), 32'h8000_0010, R_OK);
    // Slot 22 sits 2^36 below the top with rows of 64 bytes at a stride of
    // 512 KB, so it may hold 2^17 rows
    wr(addr_of(K_SLOT_BASE_LO, 22), 32'h0000_0000);
    wr(addr_of(K_SLOT_BASE_HI, 22), 32'h0000_FFF0);
    wr(addr_of(K_SLOT_ROWS, 22), 16);
    wr(addr_of(K_SLOT_STRIDE, 22), 32'h0008_0000);
    wr_rule(addr_of(K_SLOT_CFG, 22), 32'h8000_0010, R_OK);
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0010_0000, R_SLOT_EXTENT);
    // Behind a write of the same slot, the rows check meets the forming of
    // that write's invalidation offer, which shares the multiplier
    for (int gap = 0; gap < 6; gap++) begin
      wait_inval_idle();
      wr_rule(addr_of(K_SLOT_STRIDE, 22), 32'h0008_0000, R_OK);
      wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0010_0000, R_SLOT_EXTENT, 4'hF, gap);
    end
    wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0002_0001, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_ROWS, 22), 0, R_SLOT_EMPTY);
    wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0002_0000, R_OK);
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0100_0000, R_SLOT_EXTENT, 4'b1000);
    wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0001_0000, R_OK, 4'b0100);
    wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0000_0001, R_OK, 4'b0001);
    wr_rule(addr_of(K_SLOT_ROWS, 22), 32'h0002_0000, R_OK);
    // At 2^17 rows a stride 4 bytes longer ends 60 bytes past 2^48
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_STRIDE, 22), 32'h0008_0004, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_STRIDE, 22), 0, R_SLOT_EMPTY);
    wr_rule(addr_of(K_SLOT_STRIDE, 22), 32'h0008_0002, R_STRIDE);
    wr_rule(addr_of(K_SLOT_STRIDE, 22), 32'h0004_0000, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 22), 32'h0008_0000, R_OK, 4'b0100);
    wr_rule(addr_of(K_SLOT_STRIDE, 22), 32'h0000_0004, R_SLOT_EXTENT, 4'b0001);
    wr_rule(addr_of(K_SLOT_STRIDE, 22), 32'hFF00_0000, R_OK, 4'b1000);
    rd(addr_of(K_SLOT_STRIDE, 22));
    // An UPDATE slot keeps a stride of at least the row and its state word
    wr(addr_of(K_SLOT_BASE_LO, 23), 32'h0000_0000);
    wr(addr_of(K_SLOT_BASE_HI, 23), 32'h0000_0020);
    wr(addr_of(K_SLOT_ROWS, 23), 8);
    wr(addr_of(K_SLOT_STRIDE, 23), 260);
    wr_rule(addr_of(K_SLOT_CFG, 23), 32'h8600_0040, R_OK);
    wait_inval_idle();
    wr_rule(addr_of(K_SLOT_STRIDE, 23), 256, R_SLOT_UPD_STRIDE);
    wr_rule(addr_of(K_SLOT_STRIDE, 23), 32'h0000_0000, R_SLOT_UPD_STRIDE, 4'b0001);
    wr_rule(addr_of(K_SLOT_STRIDE, 23), 264, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 23), 260, R_OK);
    wr_rule(addr_of(K_SLOT_ROWS, 23), 0, R_SLOT_EMPTY);
    wr_rule(addr_of(K_SLOT_ROWS, 23), 32'h0100_0001, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 23), 32'h8200_0040, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 23), 256, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 23), 252, R_SLOT_UPD_STRIDE);
    // 2^24 + 1 rows of 256 bytes from 2^48 - 2^32 end 256 bytes past the top
    wr_rule(addr_of(K_SLOT_BASE_HI, 23), 32'h0000_FFFF, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_BASE_HI, 23), 32'h0000_FFFE, R_OK);

    // Each write is checked with the other registers as they stand, so a
    // legal final slot can be refused on the way in one order. Clearing
    // VALID first always works. Slot 26 goes from 16 rows of 512 KB near the
    // top to 2^20 FP16 rows of 16 bytes.
    wr(addr_of(K_SLOT_BASE_LO, 26), 32'h0000_0000);
    wr(addr_of(K_SLOT_BASE_HI, 26), 32'h0000_FFF0);
    wr(addr_of(K_SLOT_ROWS, 26), 16);
    wr(addr_of(K_SLOT_STRIDE, 26), 32'h0008_0000);
    wr_rule(addr_of(K_SLOT_CFG, 26), 32'h8000_0010, R_OK);
    wr_rule(addr_of(K_SLOT_ROWS, 26), 32'h0010_0000, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_STRIDE, 26), 16, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 26), 32'h8001_0008, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 26), 32'h0008_0000, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 26), 32'h0001_0008, R_OK);
    wr_rule(addr_of(K_SLOT_ROWS, 26), 32'h0010_0000, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 26), 16, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 26), 32'h8001_0008, R_OK);
    rd(addr_of(K_SLOT_ROWS, 26));
    // Slot 27 moves 2 MB of rows from 0x1_FFF0_0000 to 0xFFFF_0000_0000,
    // refused high half first and accepted low half first
    wr(addr_of(K_SLOT_BASE_LO, 27), 32'hFFF0_0000);
    wr(addr_of(K_SLOT_BASE_HI, 27), 32'h0000_0001);
    wr(addr_of(K_SLOT_ROWS, 27), 32);
    wr(addr_of(K_SLOT_STRIDE, 27), 32'h0001_0000);
    wr_rule(addr_of(K_SLOT_CFG, 27), 32'h8000_0010, R_OK);
    wr_rule(addr_of(K_SLOT_BASE_HI, 27), 32'h0000_FFFF, R_SLOT_EXTENT);
    wr_rule(addr_of(K_SLOT_BASE_LO, 27), 32'h0000_0000, R_OK);
    wr_rule(addr_of(K_SLOT_BASE_HI, 27), 32'h0000_FFFF, R_OK);
    rd(addr_of(K_SLOT_BASE_HI, 27));
    // Slot 25, an UPDATE slot with STATE, shrinks from DIM 128 at a stride of
    // 516 to DIM 64 at 260: SLOT_CFG has to come first
    wr(addr_of(K_SLOT_BASE_LO, 25), 32'h0000_0000);
    wr(addr_of(K_SLOT_BASE_HI, 25), 32'h0000_0030);
    wr(addr_of(K_SLOT_ROWS, 25), 64);
    wr(addr_of(K_SLOT_STRIDE, 25), 516);
    wr_rule(addr_of(K_SLOT_CFG, 25), 32'h8600_0080, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 25), 260, R_SLOT_UPD_STRIDE);
    wr_rule(addr_of(K_SLOT_CFG, 25), 32'h8600_0040, R_OK);
    wr_rule(addr_of(K_SLOT_STRIDE, 25), 260, R_OK);
    wr_rule(addr_of(K_SLOT_CFG, 25), 32'h8600_0080, R_CFG_UPD_STRIDE);
    read_all();
    drain();
    random_slot_ops(3000);
    read_all();
    drain();

    // CACHE_INVAL: strobed bytes only, privileged, and a read right behind
    // a write already returns the slot
    wr(addr_of(K_CACHE_INVAL, 0), 32'h8000_0001);
    wr(addr_of(K_CACHE_INVAL, 0), 32'hFFFF_FFFF, 4'b0100);
    wr(addr_of(K_CACHE_INVAL, 0), 32'h0000_FF00, 4'b0001);
    wr(addr_of(K_CACHE_INVAL, 0), 32'hFFFF_FFFF, 4'hF, 3'b000);
    wr(addr_of(K_CACHE_INVAL, 0), 32'h0000_0000);
    wr(addr_of(K_CACHE_INVAL, 0), 32'h0000_0010, 4'hF, 3'b011);
    rd(addr_of(K_CACHE_INVAL, 0));
    wr(addr_of(K_SLOT_ROWS, 31), 7);
    wr(addr_of(K_SLOT_STRIDE, 31), 6);
    wr(addr_of(K_SLOT_BASE_HI, 0), 1, 4'b0001);
    wr(addr_of(K_SLOT_CFG, 17), 0);
    drain();
    rd(addr_of(K_CACHE_INVAL, 0));
    for (int i = 0; i < 8; i++) begin
      wr(addr_of(K_CACHE_INVAL, 0), 32'h1 << $urandom_range(31));
      rd(addr_of(K_CACHE_INVAL, 0));
      wr(addr_of(K_SLOT_ROWS, $urandom_range(31)), $urandom_range(100, 1));
      rd(addr_of(K_CACHE_INVAL, 0));
    end
    drain();

    // Queue enables, tail rules, freezing and aborts with the model's busy inputs
    for (int q = 0; q < NQ; q++) setup_domain(q % ND, q);
    wr(addr_of(K_QCTRL, 0), 1);
    wr(addr_of(K_TAIL, 0), 16);
    wr(addr_of(K_TAIL, 0), 15);
    wr(addr_of(K_TAIL, 0), 32'h0001_0003);
    wr(addr_of(K_TAIL, 0), 32'h0000_0003, 4'b0001, 3'b000);
    wr(addr_of(K_RING_LO, 0), 0);
    wr(addr_of(K_WIN_SIZE_LO, 0), 0);
    wr(addr_of(K_WEIGHT, 0), 5);
    wr(addr_of(K_QCTRL, 0), 0);
    wr(addr_of(K_QCTRL, 1), 1);
    wr(addr_of(K_QCFG, 2), 13 | (2 << 8));
    wr(addr_of(K_QCTRL, 2), 1);
    wr(addr_of(K_QCFG, 2), 0 | (2 << 8));
    wr(addr_of(K_QCTRL, 2), 1);
    wr(addr_of(K_QCFG, 3), 12 | (3 << 8));
    wr(addr_of(K_QCTRL, 3), 1);
    wr(addr_of(K_QCFG, 3), 4 | (3 << 8));
    wr(addr_of(K_CPL_LO, 4), 32'h0);
    wr(addr_of(K_QCTRL, 4), 1);
    wr(addr_of(K_RING_LO, 6), 32'h40);
    wr(addr_of(K_QCTRL, 6), 1);
    wr(addr_of(K_QCTRL, 5), 3);
    wr(addr_of(K_QCTRL, 5), 1);
    wr(addr_of(K_QCTRL, 5), 2);
    wr(addr_of(K_QCTRL, 5), 1);
    read_all();
    drain();
    events_on = 1;
    for (int q = 0; q < NQ; q++) begin
      wr(addr_of(K_QCTRL, q), 1);
      wr(addr_of(K_IRQ_ENABLE, q), 7);
    end
    repeat (50) @(posedge clk);

    // CACHE_INVAL is not frozen, so privileged writes go through while every
    // domain is active, whatever PPROT bits 2:1 say
    wr(addr_of(K_SLOT_ROWS, 5), 9);
    wr(addr_of(K_CACHE_INVAL, 0), 32'h0000_0020);
    wr(addr_of(K_CACHE_INVAL, 0), 32'hA5A5_5A5A, 4'hF, 3'b111);
    wr(addr_of(K_CACHE_INVAL, 0), 32'h0F00_0000, 4'b1000, 3'b101);
    wr(addr_of(K_CACHE_INVAL, 0), 32'hFFFF_FFFF, 4'hF, 3'b110);
    rd(addr_of(K_CACHE_INVAL, 0));
    drain();

    for (int q = 0; q < NQ; q++) begin
      wr(addr_of(K_IRQ_STATUS, q), 7, 4'hF, 3'b000, COLLIDE_CPL);
      wr(addr_of(K_IRQ_STATUS, q), 7, 4'hF, 3'b000, COLLIDE_DONE);
      wr(addr_of(K_IRQ_STATUS, q), 7, 4'hE, 3'b000);
      wr(addr_of(K_QCTRL, q), 2);
      wr(addr_of(K_QSTATUS, q), 32'hFFFF_FFFF, 4'hF, 3'b000);
      rd(addr_of(K_QSTATUS, q));
      wr(addr_of(K_QCTRL, q), 1);
      wr(addr_of(K_WIN_SIZE_LO, 2 * (q % ND)), 0);
    end
    drain();

    // Error log: fill, overflow, pop with a same-cycle entry, clear with a same-cycle drop
    events_on = 0;
    repeat (20) begin
      wr(addr_of(K_LOG_CTRL, 0), 1, 4'hF, 3'b000, COLLIDE_ERR);
      rd(addr_of(K_LOG_STATUS, 0));
    end
    for (int i = 0; i < 20; i++) begin
      wr(addr_of(K_IRQ_ENABLE, i), 0, 4'hF, 3'b000, COLLIDE_ERR);
    end
    read_all();
    wr(addr_of(K_LOG_CTRL, 0), 1, 4'hF, 3'b000, COLLIDE_ERR);
    wr(addr_of(K_LOG_CTRL, 0), 2, 4'hF, 3'b000, COLLIDE_ERR);
    rd(addr_of(K_LOG_STATUS, 0));
    wr(addr_of(K_LOG_CTRL, 0), 2, 4'h0, 3'b000);
    for (int i = 0; i < 18; i++) begin
      rd(addr_of(K_LOG_INFO, 0));
      rd(addr_of(K_LOG_COOKIE_LO, 0));
      rd(addr_of(K_LOG_COOKIE_HI, 0));
      rd(addr_of(K_LOG_DETAIL_LO, 0));
      rd(addr_of(K_LOG_DETAIL_HI, 0));
      wr(addr_of(K_LOG_CTRL, 0), 1, 4'hF, 3'b000);
    end
    rd(addr_of(K_LOG_STATUS, 0));
    drain();

    // Overflow saturation is exercised through the model with a long burst
    cpl_rate = 100;
    err_rate = 100;
    events_on = 1;
    repeat (70000) @(posedge clk);
    rd(addr_of(K_LOG_STATUS, 0));
    drain();
    if (m_overflow != 'hFFFF) fail("overflow did not saturate");
    wr(addr_of(K_LOG_CTRL, 0), 2, 4'hF, 3'b000);
    drain();
    cpl_rate = 20;
    err_rate = 30;

    // Reset with an access waiting through it, then one in the first cycle after it
    rd(addr_of(K_ID, 0));
    @(posedge clk);
    do_reset(4, 0);
    drain();
    do_reset(3, 1);
    rd(addr_of(K_TAG_MAX, 1));
    drain();
    do_reset(2, 1);
    wr(addr_of(K_WEIGHT, 3), 9);
    rd(addr_of(K_WEIGHT, 3));
    drain();

    // Random traffic with resets in the middle of it
    for (int round = 0; round < 12; round++) begin
      for (int q = 0; q < NQ; q++) setup_domain(q % ND, q);
      drain();
      random_ops(1500, round % 2);
      repeat ($urandom_range(3000, 300)) @(posedge clk);
      do_reset($urandom_range(4, 1), $urandom_range(1));
      drain();
    end

    // Every refusal rule must have been seen
    for (int r = R_ADDR; r < R_COUNT; r++) begin
      reason_e rr;
      rr = reason_e'(r);
      $display("refusal %-18s %0d", rr.name(), reason_hits[r]);
      if (reason_hits[r] == 0) fail($sformatf("refusal rule %s never exercised", rr.name()));
    end
    $display("%0d accesses, %0d refused, %0d accepted writes", accesses, refused, reason_hits[R_OK]);
    $display("%0d CACHE_INVAL writes with pulses, %0d refused, %0d slot writes with pulses", inval_writes,
             inval_refused, inval_slot_writes);
    $display("%0d CACHE_INVAL reads with slots pending", pend_reads);
    $display("%0d privileged CACHE_INVAL writes accepted with domain 1 active", inval_active);
    $display("%0d offers taken, %0d checked against the registers, %0d requested again, %0d with a request while waiting",
             offers_taken, offers_checked, offers_again, offers_waited);
    if (inval_writes < 20 || inval_refused < 5 || inval_slot_writes < 100 || pend_reads < 16 || inval_active < 4)
      fail("invalidation requests not exercised");
    if (offers_taken < 100 || offers_again < 20 || offers_waited < 5) fail("invalidation offers not exercised");
    $display("%0d slot writes refused by the VALID slot rules with the slot not pending", slot_refused_idle);
    if (slot_refused_idle < 8) fail("refused slot writes not seen with the slot idle");
    $display("TEST PASSED");
    $finish;
  end

endmodule
