// Bound checks of emp_dfetch: handshakes, slot ownership and the stop rules.
module emp_dfetch_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [15:0]  regs_q_enable,
    input logic [15:0]  abort_q_stop,
    input logic         dfetch_rd_valid,
    input logic         sched_dfetch_rd_ready,
    input logic [3:0]   dfetch_rd_queue,
    input logic [2:0]   dfetch_rd_domain,
    input logic [47:0]  dfetch_rd_addr,
    input logic [4:0]   dfetch_rd_dslot,
    input logic         rdq_desc_valid,
    input logic [4:0]   rdq_desc_dslot,
    input logic         dfetch_job_valid,
    input logic         idx_job_ready,
    input logic [5:0]   dfetch_job_jslot,
    input logic [7:0]   dfetch_job_code,
    input logic [63:0]  dfetch_job_cookie,
    input logic [47:0]  dfetch_job_cpl_addr,
    input logic         dfetch_job_phase,
    input logic [1:0]   dfetch_job_mode,
    input logic         dfetch_job_out_bf16,
    input logic         dfetch_job_update,
    input logic         dfetch_job_adagrad,
    input logic [31:0]  dfetch_job_lr,
    input logic [31:0]  dfetch_job_eps,
    input logic         wr_cpl_valid,
    input logic [5:0]   wr_cpl_jslot,
    input logic [31:0]  ds_busy,
    input logic [31:0]  ds_full,
    input logic [63:0]  job_busy,
    input logic [31:0]  fetch_count,
    input logic [15:0]  fetch_grant,
    input logic         pick_load,
    input logic [15:0]  job_grant,
    input logic         job_fire
);

  wire [59:0] rd_payload = {dfetch_rd_queue, dfetch_rd_domain, dfetch_rd_addr, dfetch_rd_dslot};
  wire [127:0] job_payload = {dfetch_job_jslot, dfetch_job_code, dfetch_job_cookie[63:0], dfetch_job_cpl_addr[47:0],
                              dfetch_job_phase, 1'b0};
  wire [65:0] upd_payload = {dfetch_job_update, dfetch_job_adagrad, dfetch_job_lr, dfetch_job_eps};

  // Handshakes
  a_rd_hold: assert property (@(posedge clk) disable iff (!rst_n)
      dfetch_rd_valid && !sched_dfetch_rd_ready |=> dfetch_rd_valid && $stable(rd_payload))
    else $error("dfetch: descriptor read dropped or changed while waiting");
  a_job_hold: assert property (@(posedge clk) disable iff (!rst_n)
      dfetch_job_valid && !idx_job_ready |=> dfetch_job_valid && $stable(job_payload))
    else $error("dfetch: job dropped or changed while waiting");
  a_job_hold_update: assert property (@(posedge clk) disable iff (!rst_n)
      dfetch_job_valid && !idx_job_ready |=> $stable(upd_payload))
    else $error("dfetch: update fields changed while the job waits");

  // Update jobs: ADAGRAD only with UPDATE, and a well-formed one has no max and no BF16 output
  a_adagrad_update: assert property (@(posedge clk) disable iff (!rst_n)
      dfetch_job_valid && dfetch_job_adagrad |-> dfetch_job_update)
    else $error("dfetch: ADAGRAD on a gather");
  a_update_fields: assert property (@(posedge clk) disable iff (!rst_n)
      dfetch_job_valid && dfetch_job_update && dfetch_job_code == 8'h00 |->
          dfetch_job_mode != 2'd3 && !dfetch_job_out_bf16)
    else $error("dfetch: update job accepted with max pooling or BF16 output");
  a_gather_fields: assert property (@(posedge clk) disable iff (!rst_n)
      dfetch_job_valid && !dfetch_job_update && dfetch_job_code == 8'h00 |->
          dfetch_job_lr == 32'd0 && dfetch_job_eps == 32'd0)
    else $error("dfetch: gather accepted with a learning rate or epsilon");
  a_known: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({dfetch_rd_valid, dfetch_job_valid}))
    else $error("dfetch: unknown valid");

  // Slot ownership
  a_rd_dslot: assert property (@(posedge clk) disable iff (!rst_n)
      dfetch_rd_valid |-> dfetch_rd_dslot[4:1] == dfetch_rd_queue && ds_busy[dfetch_rd_dslot])
    else $error("dfetch: read for a slot of another queue or not marked in flight");
  a_land_owned: assert property (@(posedge clk) disable iff (!rst_n) rdq_desc_valid |-> ds_busy[rdq_desc_dslot])
    else $error("dfetch: descriptor beat for a slot with no read in flight");
  a_slot_state: assert property (@(posedge clk) disable iff (!rst_n) (ds_busy & ds_full) == '0)
    else $error("dfetch: descriptor slot both in flight and full");
  a_job_owned: assert property (@(posedge clk) disable iff (!rst_n) dfetch_job_valid |-> job_busy[dfetch_job_jslot])
    else $error("dfetch: job broadcast on a free job slot");
  a_cpl_owned: assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_valid |-> job_busy[wr_cpl_jslot])
    else $error("dfetch: completion for a free job slot");

  for (genvar q = 0; q < 16; q++) begin : g_queue
    a_prefetch_limit: assert property (@(posedge clk) disable iff (!rst_n) fetch_count[2*q +: 2] <= 2)
      else $error("dfetch: queue %0d holds more than two descriptors", q);
    a_fetch_running: assert property (@(posedge clk) disable iff (!rst_n)
        pick_load && fetch_grant[q] |-> regs_q_enable[q] && !abort_q_stop[q])
      else $error("dfetch: queue %0d fetches while disabled or stopped", q);
    a_job_running: assert property (@(posedge clk) disable iff (!rst_n)
        job_fire && job_grant[q] |-> regs_q_enable[q] && !abort_q_stop[q])
      else $error("dfetch: queue %0d starts a job while disabled or stopped", q);
  end

endmodule

bind emp_dfetch emp_dfetch_chk u_dfetch_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_q_enable         (regs_q_enable),
    .abort_q_stop          (abort_q_stop),
    .dfetch_rd_valid       (dfetch_rd_valid),
    .sched_dfetch_rd_ready (sched_dfetch_rd_ready),
    .dfetch_rd_queue       (dfetch_rd_queue),
    .dfetch_rd_domain      (dfetch_rd_domain),
    .dfetch_rd_addr        (dfetch_rd_addr),
    .dfetch_rd_dslot       (dfetch_rd_dslot),
    .rdq_desc_valid        (rdq_desc_valid),
    .rdq_desc_dslot        (rdq_desc_dslot),
    .dfetch_job_valid      (dfetch_job_valid),
    .idx_job_ready         (idx_job_ready),
    .dfetch_job_jslot      (dfetch_job_jslot),
    .dfetch_job_code       (dfetch_job_code),
    .dfetch_job_cookie     (dfetch_job_cookie),
    .dfetch_job_cpl_addr   (dfetch_job_cpl_addr),
    .dfetch_job_phase      (dfetch_job_phase),
    .dfetch_job_mode       (dfetch_job_mode),
    .dfetch_job_out_bf16   (dfetch_job_out_bf16),
    .dfetch_job_update     (dfetch_job_update),
    .dfetch_job_adagrad    (dfetch_job_adagrad),
    .dfetch_job_lr         (dfetch_job_lr),
    .dfetch_job_eps        (dfetch_job_eps),
    .wr_cpl_valid          (wr_cpl_valid),
    .wr_cpl_jslot          (wr_cpl_jslot),
    .ds_busy               (ds_busy),
    .ds_full               (ds_full),
    .job_busy              (job_busy),
    .fetch_count           (fetch_count),
    .fetch_grant           (fetch_grant),
    .pick_load             (pick_load),
    .job_grant             (job_grant),
    .job_fire              (job_fire)
);
