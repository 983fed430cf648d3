// Bound checkers for the read scheduler and its quota counters.
module emp_sched_chk #(
    parameter int RM_W = 192
) (
    input logic             clk,
    input logic             rst_n,
    input logic             dfetch_rd_valid,
    input logic             sched_dfetch_rd_ready,
    input logic [2:0]       dfetch_rd_domain,
    input logic [7:0]       sched_dfetch_room,
    input logic             idx_rd_valid,
    input logic             sched_idx_rd_ready,
    input logic [2:0]       idx_rd_domain,
    input logic [7:0]       sched_idx_room,
    input logic [15:0]      idx_row_valid,
    input logic [15:0]      sched_row_pop,
    input logic             sched_ctl_valid,
    input logic             rdq_ctl_ready,
    input logic [2:0]       sched_ctl_domain,
    input logic [47:0]      sched_ctl_addr,
    input logic [2:0]       sched_ctl_beats,
    input logic [0:0]       sched_ctl_dest,
    input logic [7:0]       sched_ctl_dest_id,
    input logic             sched_row_valid,
    input logic             rob_row_ready,
    input logic [RM_W-1:0]  sched_row_meta,
    input logic [47:0]      sched_row_addr,
    input logic [5:0]       sched_row_split,
    input logic             turn_valid,
    input logic             turn_fit,
    input logic             claim,
    input logic             grant_ctl,
    input logic [7:0]       grant_row_dom,
    input logic [7:0]       grant_ctl_dom,
    input logic [7:0]       line_fit_all,
    input logic [7:0]       tag_fit_all,
    input logic [7:0]       ent_fit_all,
    input logic [7:0]       ctl_fit_all
);

  // One grant per cycle
  a_one_grant: assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({(sched_row_pop != 16'd0), grant_ctl}));

  // An offer made while its domain has room is taken in that cycle
  a_dfetch_room: assert property (@(posedge clk) disable iff (!rst_n)
      (dfetch_rd_valid && sched_dfetch_room[dfetch_rd_domain]) |-> sched_dfetch_rd_ready);
  a_idx_room: assert property (@(posedge clk) disable iff (!rst_n)
      (idx_rd_valid && sched_idx_room[idx_rd_domain]) |-> sched_idx_rd_ready);

  a_pop_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_row_pop));
  // A pop takes the candidate registered from the heads of the cycle before
  a_pop_valid: assert property (@(posedge clk) disable iff (!rst_n) (sched_row_pop & ~$past(idx_row_valid)) == 16'd0);

  // Outputs hold under backpressure
  a_ctl_hold: assert property (@(posedge clk) disable iff (!rst_n)
      (sched_ctl_valid && !rdq_ctl_ready) |=> (sched_ctl_valid &&
      $stable({sched_ctl_domain, sched_ctl_addr, sched_ctl_beats, sched_ctl_dest, sched_ctl_dest_id})));
  a_row_hold: assert property (@(posedge clk) disable iff (!rst_n)
      (sched_row_valid && !rob_row_ready) |=> (sched_row_valid &&
      $stable({sched_row_meta, sched_row_addr, sched_row_split})));

  // A claim belongs to a turn holder that cannot send yet
  a_claim_turn: assert property (@(posedge clk) disable iff (!rst_n) claim |-> (turn_valid && !turn_fit));

  // Grants only where the quota counters allow them
  a_row_fits: assert property (@(posedge clk) disable iff (!rst_n)
      (grant_row_dom & ~(line_fit_all & tag_fit_all & ent_fit_all)) == 8'd0);
  a_ctl_fits: assert property (@(posedge clk) disable iff (!rst_n) (grant_ctl_dom & ~ctl_fit_all) == 8'd0);
  a_one_domain: assert property (@(posedge clk) disable iff (!rst_n) $onehot0({grant_row_dom, grant_ctl_dom}));

  a_no_x: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({sched_row_pop, sched_dfetch_rd_ready, sched_idx_rd_ready, sched_ctl_valid, sched_row_valid,
                   grant_ctl, sched_dfetch_room, sched_idx_room}));

endmodule

module emp_sched_ctl_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dfetch_rd_valid,
    input logic       sched_dfetch_rd_ready,
    input logic       idx_rd_valid,
    input logic       sched_idx_rd_ready,
    input logic       grant_ctl,
    input logic       ctl_any,
    input logic       grant_desc,
    input logic       grant_idx,
    input logic [7:0] desc_waiting,
    input logic [7:0] desc_pop,
    input logic [7:0] idx_waiting,
    input logic [7:0] idx_pop
);

  // One source per grant, only to a waiting read
  a_ctl_any: assert property (@(posedge clk) disable iff (!rst_n) grant_ctl |-> ctl_any);
  a_ctl_source: assert property (@(posedge clk) disable iff (!rst_n) grant_ctl == (grant_desc || grant_idx));
  a_desc_idx: assert property (@(posedge clk) disable iff (!rst_n) !(grant_desc && grant_idx));
  a_desc_pop: assert property (@(posedge clk) disable iff (!rst_n)
      (grant_desc && desc_waiting != 8'd0) |-> ($onehot(desc_pop) && (desc_pop & ~desc_waiting) == 8'd0));
  a_desc_pop_grant: assert property (@(posedge clk) disable iff (!rst_n) (desc_pop != 8'd0) |-> grant_desc);
  a_idx_pop: assert property (@(posedge clk) disable iff (!rst_n)
      (grant_idx && idx_waiting != 8'd0) |-> ($onehot(idx_pop) && (idx_pop & ~idx_waiting) == 8'd0));
  a_idx_pop_grant: assert property (@(posedge clk) disable iff (!rst_n) (idx_pop != 8'd0) |-> grant_idx);

  // Grants come from held reads only
  a_desc_held: assert property (@(posedge clk) disable iff (!rst_n) grant_desc |-> desc_waiting != 8'd0);
  a_idx_held: assert property (@(posedge clk) disable iff (!rst_n) grant_idx |-> idx_waiting != 8'd0);
  a_dfetch_valid: assert property (@(posedge clk) disable iff (!rst_n) sched_dfetch_rd_ready |-> dfetch_rd_valid);
  a_idx_valid: assert property (@(posedge clk) disable iff (!rst_n) sched_idx_rd_ready |-> idx_rd_valid);

  a_no_x: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ctl_any, desc_waiting, idx_waiting}));

endmodule

module emp_sched_acct_chk #(
    parameter int CNT_W = 10,
    parameter int TOTAL = 512,
    parameter int ND    = 8,
    parameter int CTL_NEED = 0,
    parameter int NEED_W = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [ND*CNT_W-1:0]     cfg_rsv,
    input logic [ND*CNT_W-1:0]     cfg_max,
    input logic                    free_valid,
    input logic [2:0]              free_domain,
    input logic                    free2_valid,
    input logic [2:0]              free2_domain,
    input logic [ND-1:0]           grant_row,
    input logic [ND-1:0]           grant_ctl,
    input logic [ND*NEED_W-1:0]    row_need,
    input logic [CNT_W-1:0]        used [ND],
    input logic signed [CNT_W+1:0] room [ND],
    input logic [CNT_W-1:0]        left [ND],
    input logic [CNT_W-1:0]        free_count,
    input logic signed [CNT_W+1:0] pool
);

  int used_sum;
  int left_sum;
  int claim_sum;
  int rsv_sum;
  bit over_max;
  bit underflow;

  // Returns per domain this cycle, both ports may name the same one
  function automatic int returns(int d);
    return ((free_valid && free_domain == d) ? 1 : 0) + ((free2_valid && free2_domain == d) ? 1 : 0);
  endfunction

  always_comb begin
    used_sum  = 0;
    left_sum  = 0;
    claim_sum = 0;
    rsv_sum   = 0;
    over_max  = 1'b0;
    underflow = 1'b0;
    for (int d = 0; d < ND; d++) begin
      if (returns(d) > int'(used[d])) underflow = 1'b1;
      used_sum  += int'(used[d]);
      left_sum  += int'(left[d]);
      rsv_sum   += int'(cfg_rsv[d*CNT_W+:CNT_W]);
      claim_sum += (used[d] > cfg_rsv[d*CNT_W+:CNT_W]) ? int'(used[d]) : int'(cfg_rsv[d*CNT_W+:CNT_W]);
      if (used[d] > cfg_max[d*CNT_W+:CNT_W]) over_max = 1'b1;
    end
  end

  // Exact counts
  a_one_grant: assert property (@(posedge clk) disable iff (!rst_n) $onehot0({grant_row, grant_ctl}));
  a_no_underflow: assert property (@(posedge clk) disable iff (!rst_n) !underflow);
  a_total: assert property (@(posedge clk) disable iff (!rst_n) used_sum + int'(free_count) == TOTAL);
  a_pool: assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> (int'(pool) == int'(free_count) - left_sum));

  // Counts equal grants minus returns
  logic [CNT_W-1:0] held [ND];
  bit               inexact;

  always_comb begin
    inexact = 1'b0;
    for (int d = 0; d < ND; d++) begin
      if (used[d] != held[d]) inexact = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < ND; d++) held[d] <= '0;
    end else begin
      for (int d = 0; d < ND; d++) begin
        held[d] <= held[d] + (grant_row[d] ? CNT_W'(row_need[d*NEED_W+:NEED_W]) : '0) + (grant_ctl[d] ? CNT_W'(CTL_NEED) : '0)
                 - CNT_W'(returns(d));
      end
    end
  end

  a_exact: assert property (@(posedge clk) disable iff (!rst_n) !inexact);

  // Maxima and reservations hold while the configuration is legal and static
  a_max: assert property (@(posedge clk) disable iff (!rst_n)
      ($stable(cfg_max) && $stable(cfg_rsv)) |-> !over_max);
  a_reserved: assert property (@(posedge clk) disable iff (!rst_n)
      ($stable(cfg_rsv) && rsv_sum <= TOTAL && claim_sum > $past(claim_sum)) |-> (claim_sum <= TOTAL));

  // Invariants of the unbounded proof. Room and reservation left follow the
  // counts one cycle after a quota write, and the pool stays non-negative
  // while the quotas do not change.
  bit derived_ok;
  bit fresh_ok;

  always_comb begin
    derived_ok = 1'b1;
    fresh_ok   = (free_count == TOTAL) && (pool == '0);
    for (int d = 0; d < ND; d++) begin
      if (int'(room[d]) != int'(cfg_max[d*CNT_W+:CNT_W]) - int'(used[d])) derived_ok = 1'b0;
      if (int'(left[d]) != ((cfg_rsv[d*CNT_W+:CNT_W] > used[d]) ? int'(cfg_rsv[d*CNT_W+:CNT_W]) - int'(used[d]) : 0))
        derived_ok = 1'b0;
      if (used[d] != '0 || left[d] != '0 || room[d] != '0) fresh_ok = 1'b0;
    end
  end

  a_fresh: assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> fresh_ok);
  a_derived: assert property (@(posedge clk) disable iff (!rst_n)
      ($past(rst_n) && $stable(cfg_max) && $stable(cfg_rsv)) |-> derived_ok);
  a_pool_min: assert property (@(posedge clk) disable iff (!rst_n)
      ($past(rst_n) && $stable(cfg_max) && $stable(cfg_rsv) && $past(pool) >= 0) |-> pool >= 0);

endmodule

bind emp_sched emp_sched_chk #(
    .RM_W(RM_W)
) u_sched_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dfetch_rd_valid      (dfetch_rd_valid),
    .sched_dfetch_rd_ready(sched_dfetch_rd_ready),
    .dfetch_rd_domain     (dfetch_rd_domain),
    .sched_dfetch_room    (sched_dfetch_room),
    .idx_rd_valid         (idx_rd_valid),
    .sched_idx_rd_ready   (sched_idx_rd_ready),
    .idx_rd_domain        (idx_rd_domain),
    .sched_idx_room       (sched_idx_room),
    .idx_row_valid        (idx_row_valid),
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
    .turn_valid           (turn_valid),
    .turn_fit             (turn_fit),
    .claim                (claim),
    .grant_ctl            (grant_ctl),
    .grant_row_dom        (grant_row_dom),
    .grant_ctl_dom        (grant_ctl_dom),
    .line_fit_all         (line_fit_all),
    .tag_fit_all          (tag_fit_all),
    .ent_fit_all          (ent_fit_all),
    .ctl_fit_all          (ctl_fit_all)
);

bind emp_sched_ctl emp_sched_ctl_chk u_ctl_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dfetch_rd_valid      (dfetch_rd_valid),
    .sched_dfetch_rd_ready(sched_dfetch_rd_ready),
    .idx_rd_valid         (idx_rd_valid),
    .sched_idx_rd_ready   (sched_idx_rd_ready),
    .grant_ctl            (grant_ctl),
    .ctl_any              (ctl_any),
    .grant_desc           (grant_desc),
    .grant_idx            (grant_idx),
    .desc_waiting         (desc_waiting),
    .desc_pop             (desc_pop),
    .idx_waiting          (idx_waiting),
    .idx_pop              (idx_pop)
);

bind emp_sched_acct emp_sched_acct_chk #(
    .CNT_W   (CNT_W),
    .TOTAL   (TOTAL),
    .ND      (DOMAINS),
    .CTL_NEED(CTL_NEED),
    .NEED_W  (NEED_W)
) u_acct_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_rsv     (cfg_rsv),
    .cfg_max     (cfg_max),
    .free_valid  (free_valid),
    .free_domain (free_domain),
    .free2_valid (free2_valid),
    .free2_domain(free2_domain),
    .grant_row   (grant_row),
    .grant_ctl   (grant_ctl),
    .row_need    (row_need),
    .used        (used),
    .room        (room),
    .left        (left),
    .free_count  (free_count),
    .pool        (pool)
);
