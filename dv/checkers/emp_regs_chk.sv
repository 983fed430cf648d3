// Bound checks of emp_regs: APB response timing, interrupts, log and the invariants the refusal rules keep.
module emp_regs_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         apb_rst_n,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pready,
    input logic         apb_pslverr,
    input logic [767:0] regs_q_ring_base,
    input logic [767:0] regs_q_cpl_base,
    input logic [63:0]  regs_q_log2size,
    input logic [47:0]  regs_q_domain,
    input logic [15:0]  regs_q_oob_fault,
    input logic [15:0]  regs_q_enable,
    input logic [255:0] regs_q_tail,
    input logic [15:0]  regs_q_abort,
    input logic [63:0]  regs_d_weight,
    input logic [71:0]  regs_d_tag_rsv,
    input logic [71:0]  regs_d_tag_max,
    input logic [79:0]  regs_d_line_rsv,
    input logic [79:0]  regs_d_line_max,
    input logic [31:0]  regs_d_way_mask,
    input logic [63:0]  regs_d_ent_rsv,
    input logic [63:0]  regs_d_ent_max,
    input logic [767:0] regs_w_base,
    input logic [767:0] regs_w_size,
    input logic [1535:0] regs_s_base,
    input logic [1023:0] regs_s_rows,
    input logic [639:0] regs_s_stride,
    input logic [319:0] regs_s_dim,
    input logic [63:0]  regs_s_fmt,
    input logic [31:0]  regs_s_cacheable,
    input logic [31:0]  regs_s_valid,
    input logic [31:0]  regs_s_update,
    input logic [31:0]  regs_s_state,
    input logic [15:0]  queue_active,
    input logic [7:0]   domain_active,
    input logic [47:0]  irq_status,
    input logic [47:0]  irq_enable,
    input logic [4:0]   log_count,
    input logic [15:0]  irq,
    input logic [783:0] ring_end,
    input logic [783:0] cpl_end,
    input logic [783:0] win_end,
    input logic [11:0]  tag_rsv_total,
    input logic [12:0]  line_rsv_total,
    input logic [10:0]  ent_rsv_total,
    input logic         regs_inval_valid,
    input logic         cache_inval_ready,
    input logic [4:0]   regs_inval_slot,
    input logic [41:0]  regs_inval_first,
    input logic [41:0]  regs_inval_last,
    input logic         cache_inval_done,
    input logic [31:0]  regs_s_inval_pending,
    input logic [31:0]  inval_again
);

  localparam int NQ = 16;
  localparam int ND = 8;

  // APB
  a_pready_reset: assert property (@(posedge clk) !rst_n |-> !apb_pready)
    else $error("regs: PREADY high in reset");

  // PREADY's copy of the synchronized reset equals the reset once it has been seen
  logic rst_copy_armed = 1'b0;
  always @(posedge clk) if (!rst_n) rst_copy_armed <= 1'b1;
  a_pready_reset_copy: assert property (@(posedge clk) rst_copy_armed |-> apb_rst_n == rst_n)
    else $error("regs: PREADY reset copy differs from the synchronized reset");

  a_pslverr_access: assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable)
    else $error("regs: PSLVERR outside an access phase");

  // Interrupts and log
  logic [NQ-1:0] irq_expected;
  always_comb begin
    for (int q = 0; q < NQ; q++) irq_expected[q] = |(irq_status[3*q +: 3] & irq_enable[3*q +: 3]);
  end
  a_irq: assert property (@(posedge clk) irq == irq_expected)
    else $error("regs: irq is not the OR of status and enable");
  a_log_depth: assert property (@(posedge clk) disable iff (!rst_n) log_count <= 16)
    else $error("regs: log holds more than 16 entries");

  // Invalidation offers: held until taken, only for a pending slot, and the
  // second bit only on the slot on offer
  a_offer_hold: assert property (@(posedge clk) disable iff (!rst_n)
      regs_inval_valid && !cache_inval_ready |=>
          regs_inval_valid && $stable({regs_inval_slot, regs_inval_first, regs_inval_last}))
    else $error("regs: invalidation offer dropped or changed while waiting");
  a_offer_pending: assert property (@(posedge clk) disable iff (!rst_n)
      regs_inval_valid |-> regs_s_inval_pending[regs_inval_slot])
    else $error("regs: offer of slot %0d, which is not pending", regs_inval_slot);
  a_again_slot: assert property (@(posedge clk) disable iff (!rst_n)
      (inval_again & ~(32'd1 << regs_inval_slot)) == '0 && (inval_again & ~regs_s_inval_pending) == '0)
    else $error("regs: second invalidation bit %h off the slot on offer", inval_again);

  // Quotas stay within the rules
  logic [11:0] tag_sum;
  logic [12:0] line_sum;
  logic [10:0] ent_sum;
  always_comb begin
    tag_sum = '0;
    line_sum = '0;
    ent_sum = '0;
    for (int d = 0; d < ND; d++) begin
      tag_sum += regs_d_tag_rsv[9*d +: 9];
      line_sum += regs_d_line_rsv[10*d +: 10];
      ent_sum += regs_d_ent_rsv[8*d +: 8];
    end
  end
  // One largest request stays outside the reservations
  a_tag_sum: assert property (@(posedge clk) disable iff (!rst_n) tag_sum <= 256 - 33)
    else $error("regs: tag reservations leave no room for a largest request");
  a_line_sum: assert property (@(posedge clk) disable iff (!rst_n) line_sum <= 512 - 33)
    else $error("regs: line reservations leave no room for a largest request");
  a_ent_sum: assert property (@(posedge clk) disable iff (!rst_n) ent_sum <= 128 - 1)
    else $error("regs: entry reservations leave no entry in the pool");

  // Derived totals and ends match the registers they come from
  a_tag_total: assert property (@(posedge clk) disable iff (!rst_n) tag_rsv_total == tag_sum)
    else $error("regs: tag reservation total %0d, sum %0d", tag_rsv_total, tag_sum);
  a_line_total: assert property (@(posedge clk) disable iff (!rst_n) line_rsv_total == line_sum)
    else $error("regs: line reservation total %0d, sum %0d", line_rsv_total, line_sum);
  a_ent_total: assert property (@(posedge clk) disable iff (!rst_n) ent_rsv_total == ent_sum)
    else $error("regs: entry reservation total %0d, sum %0d", ent_rsv_total, ent_sum);

  for (genvar d = 0; d < ND; d++) begin : g_domain
    a_weight: assert property (@(posedge clk) disable iff (!rst_n) regs_d_weight[8*d +: 8] != 0)
      else $error("regs: domain %0d weight zero", d);
    a_tag_max: assert property (@(posedge clk) disable iff (!rst_n)
        regs_d_tag_max[9*d +: 9] >= 33 && regs_d_tag_max[9*d +: 9] <= 256 &&
        regs_d_tag_rsv[9*d +: 9] <= regs_d_tag_max[9*d +: 9])
      else $error("regs: domain %0d tag quota out of range", d);
    a_line_max: assert property (@(posedge clk) disable iff (!rst_n)
        regs_d_line_max[10*d +: 10] >= 33 && regs_d_line_max[10*d +: 10] <= 512 &&
        regs_d_line_rsv[10*d +: 10] <= regs_d_line_max[10*d +: 10])
      else $error("regs: domain %0d line quota out of range", d);
    a_ent_max: assert property (@(posedge clk) disable iff (!rst_n)
        regs_d_ent_max[8*d +: 8] >= 1 && regs_d_ent_max[8*d +: 8] <= 128 &&
        regs_d_ent_rsv[8*d +: 8] <= regs_d_ent_max[8*d +: 8])
      else $error("regs: domain %0d entry quota out of range", d);

    // Frozen while active
    a_domain_frozen: assert property (@(posedge clk) disable iff (!rst_n)
        domain_active[d] |=> $stable({regs_d_tag_rsv[9*d +: 9], regs_d_tag_max[9*d +: 9],
                                      regs_d_line_rsv[10*d +: 10], regs_d_line_max[10*d +: 10],
                                      regs_d_way_mask[4*d +: 4], regs_w_base[96*d +: 96], regs_w_size[96*d +: 96],
                                      regs_s_base[192*d +: 192], regs_s_rows[128*d +: 128],
                                      regs_s_stride[80*d +: 80], regs_s_dim[40*d +: 40], regs_s_fmt[8*d +: 8],
                                      regs_s_cacheable[4*d +: 4], regs_s_valid[4*d +: 4],
                                      regs_d_ent_rsv[8*d +: 8], regs_d_ent_max[8*d +: 8],
                                      regs_s_update[4*d +: 4], regs_s_state[4*d +: 4]}))
      else $error("regs: domain %0d changed while active", d);
  end

  for (genvar w = 0; w < 2 * ND; w++) begin : g_window
    a_window_end: assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, regs_w_base[48*w +: 48]} + {1'b0, regs_w_size[48*w +: 48]} <= 49'h1_0000_0000_0000 &&
        regs_w_base[48*w +: 6] == 0 && regs_w_size[48*w +: 6] == 0)
      else $error("regs: window %0d misaligned or past the address space", w);
    a_window_derived: assert property (@(posedge clk) disable iff (!rst_n)
        win_end[49*w +: 49] == {1'b0, regs_w_base[48*w +: 48]} + {1'b0, regs_w_size[48*w +: 48]})
      else $error("regs: window %0d end register out of step", w);
  end

  function automatic logic [63:0] row_bytes_of(logic [9:0] dim, logic [1:0] fmt, logic state);
    logic [63:0] bytes;
    case (fmt)
      2'd0:    bytes = 64'(dim) * 4;
      2'd3:    bytes = 64'(dim) + 8;
      default: bytes = 64'(dim) * 2;
    endcase
    return bytes + (state ? 64'd4 : 64'd0);
  endfunction

  // Every write to a VALID slot is checked, so the SLOT_CFG rules hold for as
  // long as VALID is set
  for (genvar s = 0; s < 4 * ND; s++) begin : g_slot
    wire [63:0] row_bytes = row_bytes_of(regs_s_dim[10*s +: 10], regs_s_fmt[2*s +: 2], regs_s_state[s]);
    wire [63:0] extent_end = 64'(regs_s_base[48*s +: 48]) +
                             (64'(regs_s_rows[32*s +: 32]) - 64'd1) * 64'(regs_s_stride[20*s +: 20]) + row_bytes;

    a_slot_dim: assert property (@(posedge clk) disable iff (!rst_n)
        regs_s_valid[s] |-> regs_s_dim[10*s +: 3] == 0 && regs_s_dim[10*s +: 10] >= 8 && regs_s_dim[10*s +: 10] <= 512)
      else $error("regs: valid slot %0d with a bad dimension", s);
    a_slot_align: assert property (@(posedge clk) disable iff (!rst_n)
        regs_s_base[48*s +: 6] == 0 && regs_s_stride[20*s +: 2] == 0)
      else $error("regs: slot %0d misaligned", s);
    a_slot_extent: assert property (@(posedge clk) disable iff (!rst_n)
        regs_s_valid[s] |-> regs_s_rows[32*s +: 32] != 0 && regs_s_stride[20*s +: 20] != 0 &&
                            extent_end <= 64'h1_0000_0000_0000)
      else $error("regs: valid slot %0d without rows or stride, or with its extent past 2^48", s);
    a_slot_update: assert property (@(posedge clk) disable iff (!rst_n)
        regs_s_valid[s] && regs_s_update[s] |-> !regs_s_cacheable[s] && regs_s_fmt[2*s +: 2] != 2'd3 &&
                                                64'(regs_s_stride[20*s +: 20]) >= row_bytes)
      else $error("regs: update slot %0d cacheable, INT8 or with rows sharing bytes", s);
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    a_abort_clears_enable: assert property (@(posedge clk) disable iff (!rst_n)
        regs_q_abort[q] |-> !regs_q_enable[q])
      else $error("regs: queue %0d abort pulse with ENABLE set", q);
    a_abort_pulse: assert property (@(posedge clk) disable iff (!rst_n) regs_q_abort[q] |=> !regs_q_abort[q])
      else $error("regs: queue %0d abort longer than one cycle", q);
    a_enable_tail: assert property (@(posedge clk) disable iff (!rst_n)
        !regs_q_enable[q] ##1 regs_q_enable[q] |-> regs_q_tail[16*q +: 16] == 0)
      else $error("regs: queue %0d enabled with a non-zero tail", q);
    a_enable_size: assert property (@(posedge clk) disable iff (!rst_n)
        regs_q_enable[q] |-> regs_q_log2size[4*q +: 4] >= 1 && regs_q_log2size[4*q +: 4] <= 12)
      else $error("regs: queue %0d enabled with a bad ring size", q);
    a_queue_frozen: assert property (@(posedge clk) disable iff (!rst_n)
        queue_active[q] |=> $stable({regs_q_ring_base[48*q +: 48], regs_q_cpl_base[48*q +: 48],
                                     regs_q_log2size[4*q +: 4], regs_q_domain[3*q +: 3], regs_q_oob_fault[q]}))
      else $error("regs: queue %0d changed while active", q);
    a_ring_align: assert property (@(posedge clk) disable iff (!rst_n)
        regs_q_ring_base[48*q +: 6] == 0 && regs_q_cpl_base[48*q +: 6] == 0)
      else $error("regs: queue %0d ring base misaligned", q);
    a_ring_derived: assert property (@(posedge clk) disable iff (!rst_n)
        ring_end[49*q +: 49] == {1'b0, regs_q_ring_base[48*q +: 48]} + (49'd64 << regs_q_log2size[4*q +: 4]) &&
        cpl_end[49*q +: 49] == {1'b0, regs_q_cpl_base[48*q +: 48]} + (49'd16 << regs_q_log2size[4*q +: 4]))
      else $error("regs: queue %0d ring end registers out of step", q);
  end

endmodule

bind emp_regs emp_regs_chk u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_rst_n        (apb_rst_n),
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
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
    .regs_d_ent_rsv   (regs_d_ent_rsv),
    .regs_d_ent_max   (regs_d_ent_max),
    .regs_w_base      (regs_w_base),
    .regs_w_size      (regs_w_size),
    .regs_s_base      (regs_s_base),
    .regs_s_rows      (regs_s_rows),
    .regs_s_stride    (regs_s_stride),
    .regs_s_dim       (regs_s_dim),
    .regs_s_fmt       (regs_s_fmt),
    .regs_s_cacheable (regs_s_cacheable),
    .regs_s_valid     (regs_s_valid),
    .regs_s_update    (regs_s_update),
    .regs_s_state     (regs_s_state),
    .queue_active     (queue_active),
    .domain_active    (domain_active),
    .irq_status       (irq_status),
    .irq_enable       (irq_enable),
    .log_count        (log_count),
    .irq              (irq),
    .ring_end         (ring_end),
    .cpl_end          (cpl_end),
    .win_end          (win_end),
    .tag_rsv_total    (tag_rsv_total),
    .line_rsv_total   (line_rsv_total),
    .ent_rsv_total    (ent_rsv_total),
    .regs_inval_valid (regs_inval_valid),
    .cache_inval_ready(cache_inval_ready),
    .regs_inval_slot  (regs_inval_slot),
    .regs_inval_first (regs_inval_first),
    .regs_inval_last  (regs_inval_last),
    .cache_inval_done (cache_inval_done),
    .regs_s_inval_pending(regs_s_inval_pending),
    .inval_again      (inval_again)
);
