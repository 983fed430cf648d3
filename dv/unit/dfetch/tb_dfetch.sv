// Unit test of emp_dfetch: rings in a memory model, a reference validator and in-order job checks.
module tb_dfetch;

`include "emp_defs.vh"

  localparam int NQ = NUM_QUEUES;
  localparam int ND = NUM_DOMAINS;
  localparam int NW = NUM_WINDOWS;
  localparam int NS = NUM_SLOTS;
  localparam int CYCLE_LIMIT = 600000;
  localparam int IDLE_LIMIT = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Configuration driven straight into the unit
  logic [NQ*ADDR_W-1:0]      regs_q_ring_base;
  logic [NQ*ADDR_W-1:0]      regs_q_cpl_base;
  logic [NQ*RING_LOG2_W-1:0] regs_q_log2size;
  logic [NQ*DOMAIN_W-1:0]    regs_q_domain;
  logic [NQ-1:0]             regs_q_oob_fault;
  logic [NQ-1:0]             regs_q_enable;
  logic [NQ*RING_PTR_W-1:0]  regs_q_tail;
  logic [NW*ADDR_W-1:0]      regs_w_base;
  logic [NW*ADDR_W-1:0]      regs_w_size;
  logic [NS*ADDR_W-1:0]      regs_s_base;
  logic [NS*ROWS_W-1:0]      regs_s_rows;
  logic [NS*STRIDE_W-1:0]    regs_s_stride;
  logic [NS*DIM_W-1:0]       regs_s_dim;
  logic [NS*FMT_W-1:0]       regs_s_fmt;
  logic [NS-1:0]             regs_s_cacheable;
  logic [NS-1:0]             regs_s_valid;
  logic [NS-1:0]             regs_s_update;
  logic [NS-1:0]             regs_s_state;
  logic [NQ-1:0]             abort_q_stop;
  wire  [NQ*RING_PTR_W-1:0]  dfetch_q_head;
  wire  [NQ-1:0]             dfetch_q_busy;
  wire                       dfetch_rd_valid;
  logic                      sched_dfetch_rd_ready;
  wire  [QUEUE_W-1:0]        dfetch_rd_queue;
  wire  [DOMAIN_W-1:0]       dfetch_rd_domain;
  wire  [ADDR_W-1:0]         dfetch_rd_addr;
  wire  [DSLOT_W-1:0]        dfetch_rd_dslot;
  logic [ND-1:0]             sched_dfetch_room;
  logic [LINE_BITS-1:0]      rdq_r_data;
  logic                      rdq_r_err;
  logic                      rdq_desc_valid;
  logic [DSLOT_W-1:0]        rdq_desc_dslot;
  wire                       dfetch_job_valid;
  logic                      idx_job_ready;
  wire  [JSLOT_W-1:0]        dfetch_job_jslot;
  wire  [DOMAIN_W-1:0]       dfetch_job_domain;
  wire  [SLOT_W-1:0]         dfetch_job_slot;
  wire                       dfetch_job_cacheable;
  wire  [CODE_W-1:0]         dfetch_job_code;
  wire  [DETAIL_W-1:0]       dfetch_job_detail;
  wire  [ADDR_W-1:0]         dfetch_job_row_base;
  wire  [ROWS_W-1:0]         dfetch_job_rows;
  wire  [STRIDE_W-1:0]       dfetch_job_stride;
  wire  [DIM_W-1:0]          dfetch_job_dim;
  wire  [FMT_W-1:0]          dfetch_job_fmt;
  wire  [MODE_W-1:0]         dfetch_job_mode;
  wire                       dfetch_job_idx64;
  wire                       dfetch_job_off64;
  wire                       dfetch_job_oob_fault;
  wire  [COUNT_W-1:0]        dfetch_job_num_bags;
  wire  [COUNT_W-1:0]        dfetch_job_num_indices;
  wire  [ADDR_W-1:0]         dfetch_job_index_addr;
  wire  [ADDR_W-1:0]         dfetch_job_offset_addr;
  wire  [ADDR_W-1:0]         dfetch_job_weight_addr;
  wire  [ADDR_W-1:0]         dfetch_job_out_addr;
  wire                       dfetch_job_out_bf16;
  wire  [COOKIE_W-1:0]       dfetch_job_cookie;
  wire  [ADDR_W-1:0]         dfetch_job_cpl_addr;
  wire                       dfetch_job_phase;
  wire                       dfetch_job_update;
  wire                       dfetch_job_adagrad;
  wire  [FP_W-1:0]           dfetch_job_lr;
  wire  [FP_W-1:0]           dfetch_job_eps;
  logic                      wr_cpl_valid;
  logic [JSLOT_W-1:0]        wr_cpl_jslot;

  emp_dfetch dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_q_ring_base       (regs_q_ring_base),
    .regs_q_cpl_base        (regs_q_cpl_base),
    .regs_q_log2size        (regs_q_log2size),
    .regs_q_domain          (regs_q_domain),
    .regs_q_oob_fault       (regs_q_oob_fault),
    .regs_q_enable          (regs_q_enable),
    .regs_q_tail            (regs_q_tail),
    .regs_w_base            (regs_w_base),
    .regs_w_size            (regs_w_size),
    .regs_s_base            (regs_s_base),
    .regs_s_rows            (regs_s_rows),
    .regs_s_stride          (regs_s_stride),
    .regs_s_dim             (regs_s_dim),
    .regs_s_fmt             (regs_s_fmt),
    .regs_s_cacheable       (regs_s_cacheable),
    .regs_s_valid           (regs_s_valid),
    .abort_q_stop           (abort_q_stop),
    .dfetch_q_head          (dfetch_q_head),
    .dfetch_q_busy          (dfetch_q_busy),
    .dfetch_rd_valid        (dfetch_rd_valid),
    .sched_dfetch_rd_ready  (sched_dfetch_rd_ready),
    .dfetch_rd_queue        (dfetch_rd_queue),
    .dfetch_rd_domain       (dfetch_rd_domain),
    .dfetch_rd_addr         (dfetch_rd_addr),
    .dfetch_rd_dslot        (dfetch_rd_dslot),
    .sched_dfetch_room      (sched_dfetch_room),
    .rdq_r_data             (rdq_r_data),
    .rdq_r_err              (rdq_r_err),
    .rdq_desc_valid         (rdq_desc_valid),
    .rdq_desc_dslot         (rdq_desc_dslot),
    .dfetch_job_valid       (dfetch_job_valid),
    .idx_job_ready          (idx_job_ready),
    .dfetch_job_jslot       (dfetch_job_jslot),
    .dfetch_job_domain      (dfetch_job_domain),
    .dfetch_job_slot        (dfetch_job_slot),
    .dfetch_job_cacheable   (dfetch_job_cacheable),
    .dfetch_job_code        (dfetch_job_code),
    .dfetch_job_detail      (dfetch_job_detail),
    .dfetch_job_row_base    (dfetch_job_row_base),
    .dfetch_job_rows        (dfetch_job_rows),
    .dfetch_job_stride      (dfetch_job_stride),
    .dfetch_job_dim         (dfetch_job_dim),
    .dfetch_job_fmt         (dfetch_job_fmt),
    .dfetch_job_mode        (dfetch_job_mode),
    .dfetch_job_idx64       (dfetch_job_idx64),
    .dfetch_job_off64       (dfetch_job_off64),
    .dfetch_job_oob_fault   (dfetch_job_oob_fault),
    .dfetch_job_num_bags    (dfetch_job_num_bags),
    .dfetch_job_num_indices (dfetch_job_num_indices),
    .dfetch_job_index_addr  (dfetch_job_index_addr),
    .dfetch_job_offset_addr (dfetch_job_offset_addr),
    .dfetch_job_weight_addr (dfetch_job_weight_addr),
    .dfetch_job_out_addr    (dfetch_job_out_addr),
    .dfetch_job_out_bf16    (dfetch_job_out_bf16),
    .dfetch_job_cookie      (dfetch_job_cookie),
    .dfetch_job_cpl_addr    (dfetch_job_cpl_addr),
    .dfetch_job_phase       (dfetch_job_phase),
    .wr_cpl_valid           (wr_cpl_valid),
    .wr_cpl_jslot           (wr_cpl_jslot),
    .dfetch_job_update      (dfetch_job_update),
    .dfetch_job_adagrad     (dfetch_job_adagrad),
    .dfetch_job_lr          (dfetch_job_lr),
    .dfetch_job_eps         (dfetch_job_eps),
    .regs_s_update          (regs_s_update),
    .regs_s_state           (regs_s_state)
  );

  // ------------------------------------------------------------------
  // Test state

  // Configuration
  longint unsigned c_ring[NQ], c_cpl[NQ], c_wbase[NW], c_wsize[NW], c_sbase[NS];
  int unsigned     c_log2[NQ], c_dom[NQ], c_tail[NQ], c_srows[NS], c_sstride[NS], c_sdim[NS], c_sfmt[NS];
  bit              c_oob[NQ], c_en[NQ], c_stop[NQ], c_svalid[NS], c_scache[NS], c_supdate[NS], c_sstate[NS];

  // Scheduler model: a four-entry holding FIFO per domain that takes a read
  // whenever it has space and reports room while two entries are free. A
  // blocked domain drains nothing for a while.
  localparam int HOLD_DEPTH = 4;
  int              hold_count[ND];
  bit              hold_pop[ND];
  int              hold_blocked[ND];
  int              blocked_reads;
  int              other_reads;
  int              block_episodes;

  // Memory model
  bit [511:0]      mem[longint unsigned];
  bit              mem_err[longint unsigned];

  typedef struct {
    int              dslot;
    int              queue;
    longint unsigned addr;
    int              due;
  } read_t;
  read_t           reads[$];

  // Software and job tracking per queue
  int              exp_idx[NQ];
  bit              exp_phase[NQ];
  int              exp_seq[NQ];
  int              posted[NQ];
  int              open_jobs[NQ];
  int              jobs_done_since_enable[NQ];
  int              cpl_due[NQ][$];
  int              cpl_slot[NQ][$];
  int              quiet_cycles[NQ];
  int              last_head[NQ];
  int              busy_unknown[NQ];
  bit              stopping[NQ];
  bit              went_idle[NQ];
  int              stop_since[NQ];
  bit              enable_rise_cycle[NQ];
  int              code_hits[256];
  int              jobs_total;
  int              cacheable_jobs;
  int              update_hits[256];
  int              adagrad_ok;
  int              reads_total;
  int              drops_total;
  int              cycle;
  int              ready_mode;
  bit              posting = 1;
  longint unsigned cookie_next = 64'h0C00_0000_0000_0001;

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_dfetch: %s", msg);
  endtask

  function automatic int ring_size(int q);
    return 1 << c_log2[q];
  endfunction

  function automatic int ring_dist(int q, int from, int to);
    return (to - from) & (ring_size(q) - 1);
  endfunction

  function automatic void drive_cfg();
    for (int q = 0; q < NQ; q++) begin
      regs_q_ring_base[q*ADDR_W +: ADDR_W] = c_ring[q][47:0];
      regs_q_cpl_base[q*ADDR_W +: ADDR_W] = c_cpl[q][47:0];
      regs_q_log2size[q*RING_LOG2_W +: RING_LOG2_W] = c_log2[q];
      regs_q_domain[q*DOMAIN_W +: DOMAIN_W] = c_dom[q];
      regs_q_oob_fault[q] = c_oob[q];
      regs_q_enable[q] = c_en[q];
      regs_q_tail[q*RING_PTR_W +: RING_PTR_W] = c_tail[q];
      abort_q_stop[q] = c_stop[q];
    end
    for (int w = 0; w < NW; w++) begin
      regs_w_base[w*ADDR_W +: ADDR_W] = c_wbase[w][47:0];
      regs_w_size[w*ADDR_W +: ADDR_W] = c_wsize[w][47:0];
    end
    for (int s = 0; s < NS; s++) begin
      regs_s_base[s*ADDR_W +: ADDR_W] = c_sbase[s][47:0];
      regs_s_rows[s*ROWS_W +: ROWS_W] = c_srows[s];
      regs_s_stride[s*STRIDE_W +: STRIDE_W] = c_sstride[s];
      regs_s_dim[s*DIM_W +: DIM_W] = c_sdim[s];
      regs_s_fmt[s*FMT_W +: FMT_W] = c_sfmt[s];
      regs_s_cacheable[s] = c_scache[s];
      regs_s_valid[s] = c_svalid[s];
      regs_s_update[s] = c_supdate[s];
      regs_s_state[s] = c_sstate[s];
    end
  endfunction

  // Domain d: window 0 is 16 MB, window 1 is 64 KB, both 64-byte aligned
  function automatic void config_domains();
    for (int d = 0; d < ND; d++) begin
      c_wbase[2*d] = (longint'(d + 1) << 36) + 64'h1000_0000 + 64 * $urandom_range(1000);
      c_wsize[2*d] = 64'h100_0000;
      c_wbase[2*d+1] = (longint'(d + 1) << 36) + 64'h4000_0000 + 64 * $urandom_range(1000);
      c_wsize[2*d+1] = ($urandom_range(4) == 0) ? 0 : 64'h1_0000;
      if (d == ND - 1) begin
        // A window that ends exactly at the top of the address space
        c_wbase[2*d+1] = 64'hFFFF_FFFF_0000;
        c_wsize[2*d+1] = 64'h1_0000;
      end
      for (int s = 4 * d; s < 4 * d + 4; s++) begin
        c_svalid[s] = $urandom_range(4) != 0;
        c_sdim[s] = 8 * $urandom_range(64, 1);
        c_sfmt[s] = $urandom_range(3);
        c_scache[s] = $urandom_range(1);
        c_supdate[s] = $urandom_range(2) != 0;
        c_sstate[s] = $urandom_range(1);
        c_sbase[s] = (longint'($urandom) << 6) & 64'hFFFF_FFFF_FFC0;
        c_srows[s] = $urandom_range(100000, 1);
        c_sstride[s] = 4 * $urandom_range(1000, 1);
      end
    end
  endfunction

  function automatic void config_queue(int q);
    int d = $urandom_range(ND - 1);
    c_dom[q] = d;
    c_log2[q] = $urandom_range(4, 1);
    if ($urandom_range(9) == 0) c_log2[q] = $urandom_range(12, 5);
    c_ring[q] = c_wbase[2*d] + 64'h4_4000 * q + 64 * $urandom_range(16);
    c_cpl[q] = c_wbase[2*d] + 64'h80_0000 + 64'h1_0000 * q;
    c_oob[q] = $urandom_range(1);
  endfunction

  // Reference validation, written from the interface specification
  typedef struct {
    bit [7:0]        code;
    longint unsigned detail;
    longint unsigned cookie;
    int              slot;
    bit [1:0]        mode;
    bit              idx64, off64, bf16;
    bit              update, adagrad;
    bit [31:0]       lr, eps;
    longint unsigned num_bags, num_idx, iaddr, oaddr, waddr, outaddr;
  } exp_t;

  function automatic bit range_ok(int d, longint unsigned a, longint unsigned len);
    for (int w = 2 * d; w < 2 * d + 2; w++) begin
      if (a >= c_wbase[w] && a + len <= c_wbase[w] + c_wsize[w]) return 1;
    end
    return 0;
  endfunction

  function automatic exp_t reference(int q, int idx);
    exp_t e;
    longint unsigned da = c_ring[q] + 64 * idx;
    bit [511:0] b = mem[da];
    bit [31:0] ctrl = b[31:0];
    longint unsigned isz, osz, dim, ob;
    int d = c_dom[q];
    e.detail = da;
    e.cookie = b[447:384];
    e.slot = 4 * d + ctrl[1:0];
    e.mode = ctrl[5:4];
    e.idx64 = ctrl[8];
    e.off64 = ctrl[9];
    e.bf16 = ctrl[12];
    e.update = ctrl[16];
    e.adagrad = ctrl[17];
    e.lr = b[127:96];
    e.eps = b[479:448];
    e.num_bags = b[63:32];
    e.num_idx = b[95:64];
    e.iaddr = b[191:128];
    e.oaddr = b[255:192];
    e.waddr = b[319:256];
    e.outaddr = b[383:320];
    isz = e.idx64 ? 8 : 4;
    osz = e.off64 ? 8 : 4;
    dim = c_sdim[e.slot];
    // Gradients are FP32
    ob = (e.bf16 && !e.update) ? 2 : 4;
    if (mem_err[da]) begin
      e.code = CODE_DESC_READ;
      e.cookie = 0;
    end else if (!c_svalid[e.slot] || (e.update && (!c_supdate[e.slot] || (e.adagrad && !c_sstate[e.slot])))) begin
      e.code = CODE_BAD_SLOT;
    end else if ((ctrl & ~32'h0003_1333) != 0 || b[511:480] != 0 ||
                 (!e.update && (e.adagrad || e.lr != 0 || e.eps != 0)) ||
                 (e.update && (e.mode == MODE_MAX || e.bf16)) ||
                 e.iaddr >> 48 != 0 || e.oaddr >> 48 != 0 || e.outaddr >> 48 != 0 ||
                 (e.mode == MODE_WSUM && e.waddr >> 48 != 0)) begin
      e.code = CODE_BAD_FIELD;
    end else if (e.num_bags == 0 || e.num_bags > 24'hFF_FFFF || e.num_idx > 24'hFF_FFFF) begin
      e.code = CODE_BAD_COUNT;
    end else if (e.iaddr % isz != 0 || e.oaddr % osz != 0 || (e.mode == MODE_WSUM && e.waddr % 4 != 0) ||
                 e.outaddr % 16 != 0) begin
      e.code = CODE_BAD_ALIGN;
    end else if ((e.num_idx != 0 && !range_ok(d, e.iaddr, e.num_idx * isz)) ||
                 !range_ok(d, e.oaddr, (e.num_bags + 1) * osz) ||
                 (e.mode == MODE_WSUM && e.num_idx != 0 && !range_ok(d, e.waddr, e.num_idx * 4)) ||
                 !range_ok(d, e.outaddr, e.num_bags * dim * ob)) begin
      e.code = CODE_BAD_RANGE;
    end else begin
      e.code = CODE_OK;
      e.detail = 0;
    end
    return e;
  endfunction

  // A descriptor that is valid for the queue's domain, then broken in zero to three ways
  function automatic bit [511:0] make_desc(int q);
    bit [511:0] b = '0;
    int d = c_dom[q];
    int w = ($urandom_range(3) == 0) ? 2 * d + 1 : 2 * d;
    longint unsigned base = c_wbase[w];
    longint unsigned size = c_wsize[w];
    longint unsigned bags = $urandom_range(200, 1);
    longint unsigned nidx = ($urandom_range(9) == 0) ? 0 : $urandom_range(2000);
    bit [1:0] slot = $urandom_range(3);
    bit [1:0] mode = $urandom_range(3);
    bit i64 = $urandom_range(1);
    bit o64 = $urandom_range(1);
    bit bf = $urandom_range(1);
    longint unsigned span = (size > 64'h4000) ? size / 4 : 64'h1000;
    int breaks;
    if (size == 0) begin
      base = c_wbase[2*d];
      size = c_wsize[2*d];
      span = size / 4;
    end
    b[31:0] = {19'd0, bf, 2'd0, o64, i64, 2'd0, mode, 2'd0, slot};
    b[63:32] = bags;
    b[95:64] = nidx;
    b[191:128] = base + (longint'($urandom_range(1000)) * 8);
    b[255:192] = base + span + (longint'($urandom_range(1000)) * 8);
    b[319:256] = base + 2 * span + (longint'($urandom_range(1000)) * 4);
    b[383:320] = base + 3 * span - 64'h4_0000 + (longint'($urandom_range(1000)) * 16);
    if (size < 64'h10_0000) b[383:320] = base + 2 * span + (longint'($urandom_range(100)) * 16);
    b[447:384] = cookie_next;
    cookie_next = cookie_next + 64'h1_0001;
    // An update job: no max, no BF16 output, LR and EPS in the reserved words
    if ($urandom_range(2) == 0) begin
      b[16] = 1'b1;
      b[17] = $urandom_range(1);
      b[12] = 1'b0;
      if (mode == MODE_MAX) b[5:4] = $urandom_range(2);
      b[127:96] = $urandom;
      b[479:448] = $urandom_range(1) ? $urandom : 32'd0;
    end
    breaks = ($urandom_range(1) == 0) ? 0 : $urandom_range(3, 1);
    repeat (breaks) begin
      case ($urandom_range(23))
        19: b[17] = 1'b1;
        20: b[16] = ~b[16];
        21: b[5:4] = MODE_MAX;
        22: b[12] = 1'b1;
        23: b[480 +: 32] = 32'h1 << $urandom_range(31);
        0: b[31:0] |= 32'h1 << (2 + 4 * $urandom_range(7) + $urandom_range(1));
        1: b[127:96] = $urandom | 1;
        2: b[511:448] = longint'(1) << $urandom_range(63);
        3: b[191:176] = $urandom | 1;
        4: b[255:240] = $urandom | 1;
        5: b[319:304] = $urandom | 1;
        6: b[383:368] = $urandom | 1;
        7: b[63:32] = 0;
        8: b[63:32] = 32'h100_0000 + $urandom_range(5);
        9: b[95:64] = 32'h100_0000 + $urandom_range(5);
        10: b[128 +: 3] = $urandom_range(7, 1);
        11: b[192 +: 3] = $urandom_range(7, 1);
        12: b[256 +: 2] = $urandom_range(3, 1);
        13: b[320 +: 4] = $urandom_range(15, 1);
        14: b[191:128] = c_wbase[2*d] + c_wsize[2*d] - 8 * $urandom_range(8);
        15: b[63:32] = 32'hFF_FFFF - $urandom_range(2);
        16: b[383:320] = c_wbase[2*d] - 16;
        17: begin
          b[5:4] = MODE_WSUM;
          b[319:256] = c_wbase[2*d] + c_wsize[2*d] - 4 * $urandom_range(8);
        end
        default: b[255:192] = c_wbase[2*d] + c_wsize[2*d] - 8 * ((longint'(b[63:32]) & 64'hFF_FFFF) + 1) + 8;
      endcase
    end
    return b;
  endfunction

  // ------------------------------------------------------------------
  // Per-cycle behaviour

  task automatic clear_tracking();
    reads.delete();
    for (int d = 0; d < ND; d++) begin
      hold_count[d] = 0;
      hold_pop[d] = 0;
      hold_blocked[d] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      exp_idx[q] = 0;
      exp_phase[q] = 1;
      exp_seq[q] = 0;
      posted[q] = 0;
      open_jobs[q] = 0;
      cpl_due[q].delete();
      cpl_slot[q].delete();
      c_en[q] = 0;
      c_stop[q] = 0;
      c_tail[q] = 0;
      stopping[q] = 0;
      went_idle[q] = 0;
      busy_unknown[q] = 0;
      quiet_cycles[q] = 0;
      enable_rise_cycle[q] = 0;
    end
  endtask

  task automatic enable_queue(int q);
    config_queue(q);
    c_en[q] = 1;
    c_tail[q] = 0;
    exp_idx[q] = 0;
    exp_phase[q] = 1;
    posted[q] = 0;
    enable_rise_cycle[q] = 1;
    stopping[q] = 0;
    went_idle[q] = 0;
  endtask

  // Inputs for the next cycle
  task automatic drive();
    wr_cpl_valid = 0;
    rdq_desc_valid = 0;
    rdq_r_err = $urandom_range(1);
    rdq_r_data = {16{$urandom}};
    rdq_desc_dslot = $urandom;
    for (int q = 0; q < NQ; q++) enable_rise_cycle[q] = 0;
    if (!rst_n) begin
      sched_dfetch_rd_ready = 0;
      sched_dfetch_room = '0;
      idx_job_ready = $urandom_range(1);
      drive_cfg();
      return;
    end

    // Scheduler model: the pops of the cycle just ended, then room and space
    // for this cycle's offer
    for (int d = 0; d < ND; d++) begin
      if (hold_pop[d]) hold_count[d]--;
      sched_dfetch_room[d] = hold_count[d] <= HOLD_DEPTH - 2;
    end
    sched_dfetch_rd_ready = dfetch_rd_valid && hold_count[dfetch_rd_domain] < HOLD_DEPTH;

    // Backpressure modes change now and then. A domain is blocked at times,
    // as one at its tag maximum would be.
    if ($urandom_range(499) == 0) ready_mode = $urandom_range(3);
    if (posting && $urandom_range(1999) == 0) begin
      int d = $urandom_range(ND - 1);
      if (hold_blocked[d] == 0) block_episodes++;
      hold_blocked[d] = $urandom_range(3000, 500);
    end
    for (int d = 0; d < ND; d++) begin
      int drain_pct;
      case (ready_mode)
        0: drain_pct = 100;
        1: drain_pct = 50;
        2: drain_pct = 10;
        default: drain_pct = 70;
      endcase
      if (hold_blocked[d] > 0) begin
        hold_blocked[d]--;
        drain_pct = 0;
      end
      hold_pop[d] = hold_count[d] > 0 && $urandom_range(99) < drain_pct;
    end
    case (ready_mode)
      0: idx_job_ready = 1;
      1: idx_job_ready = $urandom_range(1);
      2: idx_job_ready = $urandom_range(3) != 0;
      default: idx_job_ready = $urandom_range(9) == 0;
    endcase

    // Descriptor beats, any due read in any order
    if (reads.size() > 0 && $urandom_range(3) != 0) begin
      int pick = $urandom_range(reads.size() - 1);
      if (reads[pick].due <= cycle) begin
        rdq_desc_valid = 1;
        rdq_desc_dslot = reads[pick].dslot;
        rdq_r_err = mem_err.exists(reads[pick].addr) ? mem_err[reads[pick].addr] : 1'b0;
        rdq_r_data = rdq_r_err ? {16{$urandom}} : mem[reads[pick].addr];
        reads.delete(pick);
      end
    end

    // Completions, in order per queue and late at times
    begin
      int q0 = $urandom_range(NQ - 1);
      for (int k = 0; k < NQ; k++) begin
        int q = (q0 + k) % NQ;
        if (!wr_cpl_valid && cpl_due[q].size() > 0 && cpl_due[q][0] <= cycle) begin
          wr_cpl_valid = 1;
          wr_cpl_jslot = cpl_slot[q].pop_front();
          void'(cpl_due[q].pop_front());
          open_jobs[q]--;
        end
      end
    end

    // Queue control: post, disable, abort, re-enable
    for (int q = 0; q < NQ; q++) begin
      if (c_en[q] && posting && posted[q] - jobs_done_since_enable[q] < ring_size(q) - 1 &&
          $urandom_range(9) < 3) begin
        longint unsigned a = c_ring[q] + 64 * c_tail[q];
        mem[a] = make_desc(q);
        mem_err[a] = $urandom_range(19) == 0;
        c_tail[q] = (c_tail[q] + 1) % ring_size(q);
        posted[q]++;
      end
      if (c_en[q] && posting && $urandom_range(3999) == 0) begin
        c_en[q] = 0;
        stopping[q] = 1;
        stop_since[q] = cycle;
        drops_total++;
        if ($urandom_range(1)) c_stop[q] = 1;
      end
      if (c_stop[q] && !dfetch_q_busy[q] && $urandom_range(3) == 0) begin
        c_stop[q] = 0;
      end
      if (!c_en[q] && !regs_q_enable[q] && !c_stop[q] && !dfetch_q_busy[q] && open_jobs[q] == 0 && posting &&
          $urandom_range(199) == 0) begin
        stopping[q] = 0;
        jobs_done_since_enable[q] = 0;
        enable_queue(q);
      end
    end
    drive_cfg();
  endtask

  // Checks on the values of the current cycle; handshakes complete at the coming edge
  task automatic sample();
    if (!rst_n) return;
    for (int q = 0; q < NQ; q++) begin
      int known = open_jobs[q];
      int head = dfetch_q_head[q*RING_PTR_W +: RING_PTR_W];
      foreach (reads[k]) if (reads[k].queue == q) known++;
      if (dfetch_rd_valid && dfetch_rd_queue == q) known++;
      if (known > 0 && !dfetch_q_busy[q]) fail($sformatf("queue %0d not busy with work outstanding", q));
      if (stopping[q] && !dfetch_q_busy[q]) went_idle[q] = 1;
      busy_unknown[q] = (dfetch_q_busy[q] && known == 0) ? busy_unknown[q] + 1 : 0;
      if (busy_unknown[q] > IDLE_LIMIT) fail($sformatf("queue %0d busy with nothing outstanding", q));
      // Progress: an enabled queue with posted work moves its HEAD
      if (head != last_head[q] || !c_en[q] || c_stop[q] || head == c_tail[q]) quiet_cycles[q] = 0;
      else quiet_cycles[q]++;
      last_head[q] = head;
      if (quiet_cycles[q] > 8000) fail($sformatf("queue %0d makes no progress at HEAD %0d", q, head));
      if (enable_rise_cycle[q] && head != 0) fail($sformatf("queue %0d HEAD %0d in the enable cycle", q, head));
      if (c_en[q] && !enable_rise_cycle[q]) begin
        if (ring_dist(q, exp_idx[q], head) > JOBS_PER_QUEUE) fail($sformatf("queue %0d HEAD %0d ahead of jobs", q, head));
      end
      if (!dfetch_q_busy[q] && !c_en[q] && head != exp_idx[q] && !enable_rise_cycle[q])
        fail($sformatf("queue %0d idle with HEAD %0d after %0d jobs", q, head, exp_idx[q]));
    end

    // Every offer finds room in the scheduler and is taken at once
    if (dfetch_rd_valid && !sched_dfetch_rd_ready)
      fail($sformatf("descriptor read of domain %0d offered without room", dfetch_rd_domain));

    // Descriptor read accepted
    if (dfetch_rd_valid && sched_dfetch_rd_ready) begin
      read_t r;
      int q = dfetch_rd_queue;
      int n = 0;
      longint unsigned ofs = dfetch_rd_addr - c_ring[q];
      hold_count[dfetch_rd_domain]++;
      if (hold_blocked[dfetch_rd_domain] > 0) blocked_reads++;
      else if (hold_blocked.sum() > 0) other_reads++;
      r.dslot = dfetch_rd_dslot;
      r.queue = q;
      r.addr = dfetch_rd_addr;
      r.due = cycle + (($urandom_range(9) == 0) ? $urandom_range(400, 50) : $urandom_range(30, 1));
      if (dfetch_rd_dslot >> 1 != q) fail("read dslot of another queue");
      if (dfetch_rd_domain != c_dom[q]) fail("read domain");
      foreach (reads[k]) begin
        if (reads[k].queue == q) n++;
        if (reads[k].dslot == dfetch_rd_dslot) fail("read into a descriptor slot already in flight");
      end
      if (n >= DSLOTS_PER_QUEUE) fail($sformatf("queue %0d has more than two reads in flight", q));
      if (ofs % 64 != 0 || ofs / 64 >= ring_size(q)) fail($sformatf("read address %h outside ring", dfetch_rd_addr));
      if (c_en[q] && ring_dist(q, exp_idx[q], ofs / 64) >= ring_dist(q, exp_idx[q], c_tail[q]))
        fail($sformatf("queue %0d read index %0d outside [%0d, %0d)", q, ofs / 64, exp_idx[q], c_tail[q]));
      reads.push_back(r);
      reads_total++;
    end

    // Job broadcast
    if (dfetch_job_valid && idx_job_ready) begin
      int q = dfetch_job_jslot[5:2];
      exp_t e = reference(q, exp_idx[q]);
      longint unsigned cpl_addr = c_cpl[q] + 16 * exp_idx[q];
      string where = $sformatf("queue %0d index %0d", q, exp_idx[q]);
      if (went_idle[q]) fail({where, ": job after the queue went idle"});
      if (dfetch_job_jslot[1:0] != exp_seq[q] % 4) fail({where, ": job slot out of order"});
      if (open_jobs[q] >= JOBS_PER_QUEUE) fail({where, ": more than four jobs started"});
      if (dfetch_job_code != e.code) fail($sformatf("%s: code %h expected %h", where, dfetch_job_code, e.code));
      if (dfetch_job_detail != e.detail) fail($sformatf("%s: detail %h expected %h", where, dfetch_job_detail, e.detail));
      if (dfetch_job_cookie != e.cookie) fail($sformatf("%s: cookie %h expected %h code %h", where, dfetch_job_cookie, e.cookie, e.code));
      if (dfetch_job_domain != c_dom[q]) fail({where, ": domain"});
      if (e.code != CODE_DESC_READ && dfetch_job_slot != e.slot % 4) fail({where, ": slot"});
      if (dfetch_job_cacheable != (e.code == CODE_OK && c_scache[e.slot]))
        fail($sformatf("%s: cacheable %b, slot cacheable %b, code %h", where, dfetch_job_cacheable, c_scache[e.slot],
                       e.code));
      if (e.code == CODE_OK && c_scache[e.slot]) cacheable_jobs++;
      if (dfetch_job_cpl_addr != cpl_addr[47:0]) fail({where, ": cpl_addr"});
      if (dfetch_job_phase != exp_phase[q]) fail({where, ": phase"});
      if (dfetch_job_oob_fault != c_oob[q]) fail({where, ": oob_fault"});
      if (e.code == CODE_OK) begin
        if (dfetch_job_update != e.update || dfetch_job_adagrad != (e.update && e.adagrad))
          fail($sformatf("%s: update %b adagrad %b expected %b %b", where, dfetch_job_update, dfetch_job_adagrad,
                         e.update, e.adagrad));
        if (e.update && (dfetch_job_lr != e.lr || dfetch_job_eps != e.eps))
          fail($sformatf("%s: LR %h EPS %h expected %h %h", where, dfetch_job_lr, dfetch_job_eps, e.lr, e.eps));
      end
      if (e.update) update_hits[e.code]++;
      if (e.update && e.adagrad && e.code == CODE_OK) adagrad_ok++;
      if (e.code != CODE_DESC_READ) begin
        if (dfetch_job_row_base != c_sbase[e.slot][47:0] || dfetch_job_rows != c_srows[e.slot] ||
            dfetch_job_stride != c_sstride[e.slot] || dfetch_job_dim != c_sdim[e.slot] ||
            dfetch_job_fmt != c_sfmt[e.slot]) fail({where, ": slot fields"});
        if (dfetch_job_mode != e.mode || dfetch_job_idx64 != e.idx64 || dfetch_job_off64 != e.off64 ||
            dfetch_job_out_bf16 != e.bf16) fail({where, ": control fields"});
        if (dfetch_job_num_bags != e.num_bags[23:0] || dfetch_job_num_indices != e.num_idx[23:0])
          fail({where, ": counts"});
        if (e.code != CODE_BAD_FIELD &&
            (dfetch_job_index_addr != e.iaddr[47:0] || dfetch_job_offset_addr != e.oaddr[47:0] ||
             dfetch_job_weight_addr != e.waddr[47:0] || dfetch_job_out_addr != e.outaddr[47:0]))
          fail({where, ": addresses"});
      end
      code_hits[e.code]++;
      jobs_total++;
      exp_seq[q]++;
      exp_idx[q] = (exp_idx[q] + 1) % ring_size(q);
      if (exp_idx[q] == 0) exp_phase[q] = !exp_phase[q];
      open_jobs[q]++;
      jobs_done_since_enable[q]++;
      cpl_slot[q].push_back(dfetch_job_jslot);
      cpl_due[q].push_back(cycle + (($urandom_range(7) == 0) ? $urandom_range(600, 100) : $urandom_range(40, 1)));
    end
  endtask

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_dfetch: watchdog at cycle %0d", cycle);
  end

  int reset_at = -1;
  int reset_len = 0;

  initial begin
    int seed = 1;
    if ($value$plusargs("seed=%d", seed)) ;
    void'($urandom(seed));
    config_domains();
    for (int q = 0; q < NQ; q++) config_queue(q);
    clear_tracking();
    for (int q = 0; q < NQ; q++) jobs_done_since_enable[q] = 0;
    ready_mode = 1;
    forever begin
      @(negedge clk);
      cycle++;
      if (reset_len > 0) begin
        rst_n = 0;
        reset_len--;
        clear_tracking();
      end else if (cycle > 3) begin
        if (!rst_n) begin
          for (int q = 0; q < NQ; q++) begin
            jobs_done_since_enable[q] = 0;
            if (q % 3 != 2) enable_queue(q);
          end
        end
        rst_n = 1;
      end
      drive();
      #1;
      sample();
    end
  end

  // Phases: steady traffic, resets in the middle of it, then a drain
  initial begin
    repeat (60000) @(posedge clk);
    for (int k = 0; k < 6; k++) begin
      repeat ($urandom_range(20000, 5000)) @(posedge clk);
      @(negedge clk);
      reset_len = $urandom_range(4, 1);
      if (k == 3) begin
        wait (!rst_n);
        config_domains();
      end
    end
    repeat (20000) @(posedge clk);
    posting = 0;
    ready_mode = 0;
    for (int wait_cycles = 0; wait_cycles < 200000; wait_cycles++) begin
      bit idle;
      idle = 1;
      @(posedge clk);
      for (int q = 0; q < NQ; q++) begin
        if (dfetch_q_busy[q] || open_jobs[q] != 0 || (c_en[q] && dfetch_q_head[q*RING_PTR_W +: RING_PTR_W] != c_tail[q]))
          idle = 0;
      end
      if (idle) break;
    end
    repeat (100) @(posedge clk);
    for (int q = 0; q < NQ; q++) begin
      if (dfetch_q_busy[q] || open_jobs[q] != 0)
        fail({$sformatf("queue %0d did not drain: busy %b, %0d jobs open, %0d completions queued, enable %b stop %b",
                       q, dfetch_q_busy[q], open_jobs[q], cpl_due[q].size(), c_en[q], c_stop[q]), $sformatf(" due %0d", cpl_due[q][0])});
      if (c_en[q] && dfetch_q_head[q*RING_PTR_W +: RING_PTR_W] != c_tail[q])
        fail($sformatf("queue %0d HEAD %0d short of TAIL %0d", q, dfetch_q_head[q*RING_PTR_W +: RING_PTR_W], c_tail[q]));
    end
    for (int c = 0; c < 7; c++) begin
      int code;
      code = (c == 0) ? CODE_OK : c;
      $display("code %02h jobs %0d", code, code_hits[code]);
      if (code_hits[code] == 0) fail($sformatf("code %02h never produced", code));
    end
    $display("%0d jobs, %0d reads, %0d disables or aborts", jobs_total, reads_total, drops_total);
    $display("%0d cacheable jobs, %0d domain blocks, %0d reads beside a blocked domain, %0d reads taken for it",
             cacheable_jobs, block_episodes, other_reads, blocked_reads);
    if (cacheable_jobs < 100 || block_episodes < 10 || other_reads < 500)
      fail("cacheable jobs or blocked domains not exercised");
    for (int c = 0; c < 7; c++) begin
      int code;
      code = (c == 0) ? CODE_OK : c;
      $display("update code %02h jobs %0d", code, update_hits[code]);
      if (update_hits[code] == 0) fail($sformatf("update code %02h never produced", code));
    end
    $display("%0d Adagrad jobs accepted", adagrad_ok);
    if (adagrad_ok < 100) fail("Adagrad jobs not exercised");
    $display("TEST PASSED");
    $finish;
  end

endmodule
