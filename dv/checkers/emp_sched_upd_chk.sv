// Bound checker for the update table of emp_sched.
module emp_sched_upd_chk #(
    parameter int ND       = 8,
    parameter int NE       = 128,
    parameter int EW       = 7,
    parameter int CW       = 8,
    parameter int AW       = 46
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ND*CW-1:0]  regs_d_ent_max,
    input logic              wr_ent_free_valid,
    input logic [EW-1:0]     wr_ent_free_idx,
    input logic              rob_ent_free_valid,
    input logic [EW-1:0]     rob_ent_free_idx,
    input logic [ND-1:0]     grant_row_dom,
    input logic [ND-1:0]     cand_upd,
    input logic [ND-1:0]     cand_new,
    input logic [ND*AW-1:0]  cand_addr,
    input logic [EW-1:0]     alloc_ent,
    input logic              grant_q,
    input logic [AW-1:0]     grant_addr_q,
    input logic [NE-1:0]     ent_valid,
    input logic [AW-1:0]     ent_addr [NE],
    input logic              ent_free_valid,
    input logic [2:0]        ent_free_domain,
    input logic              ent_free2_valid,
    input logic [2:0]        ent_free2_domain,
    input logic [ND-1:0]     hz_block_q,
    input logic [ND-1:0]     hz_clear,
    input logic              ent_claim
);

  // Granted UPD of this cycle
  logic [ND-1:0] grant_upd;
  logic [AW-1:0] grant_addr;
  logic [2:0]    grant_domain;

  always_comb begin
    grant_upd    = grant_row_dom & cand_upd;
    grant_addr   = '0;
    grant_domain = '0;
    for (int d = 0; d < ND; d++) begin
      if (grant_upd[d]) begin
        grant_addr   = cand_addr[d*AW+:AW];
        grant_domain = 3'(d);
      end
    end
  end

  // Rows in the table, or written into it next
  function automatic bit in_table(logic [AW-1:0] addr);
    for (int e = 0; e < NE; e++) if (ent_valid[e] && ent_addr[e] == addr) return 1'b1;
    return grant_q && (grant_addr_q == addr);
  endfunction

  bit grant_in_table;
  always_comb grant_in_table = (grant_upd != '0) && in_table(grant_addr);

  a_grant_clear: assert property (@(posedge clk) disable iff (!rst_n) !grant_in_table);
  a_grant_upd_one: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_upd));
  a_grant_ready: assert property (@(posedge clk) disable iff (!rst_n) (grant_row_dom & ~hz_clear) == '0);

  // Table writes keep the addresses unique, so no two valid entries share one
  bit write_dup;
  always_comb begin
    write_dup = 1'b0;
    for (int e = 0; e < NE; e++) if (grant_q && ent_valid[e] && ent_addr[e] == grant_addr_q) write_dup = 1'b1;
  end

  a_unique: assert property (@(posedge clk) disable iff (!rst_n) !write_dup);

  // Entries held from the grant to their one free, with their domain
  logic [NE-1:0] held;
  logic [2:0]    held_domain [NE];
  logic [AW-1:0] held_addr   [NE];
  int            held_count  [ND];
  logic [2:0]    free_domain_p1;
  logic [2:0]    free_domain_p2;
  logic [2:0]    free2_domain_p1;
  logic [2:0]    free2_domain_p2;

  int count_change[ND];

  always_comb begin
    for (int d = 0; d < ND; d++) begin
      count_change[d] = 0;
      if (grant_upd != '0 && grant_domain == 3'(d)) count_change[d]++;
      if (wr_ent_free_valid && held_domain[wr_ent_free_idx] == 3'(d)) count_change[d]--;
      if (rob_ent_free_valid && held_domain[rob_ent_free_idx] == 3'(d)) count_change[d]--;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      for (int d = 0; d < ND; d++) held_count[d] <= 0;
    end else begin
      for (int d = 0; d < ND; d++) held_count[d] <= held_count[d] + count_change[d];
      for (int e = 0; e < NE; e++) begin
        if ((wr_ent_free_valid && wr_ent_free_idx == EW'(e)) || (rob_ent_free_valid && rob_ent_free_idx == EW'(e)))
          held[e] <= 1'b0;
        if (grant_upd != '0 && alloc_ent == EW'(e)) begin
          held[e] <= 1'b1;
          held_domain[e] <= grant_domain;
          held_addr[e] <= grant_addr;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    free_domain_p1  <= held_domain[wr_ent_free_idx];
    free_domain_p2  <= free_domain_p1;
    free2_domain_p1 <= held_domain[rob_ent_free_idx];
    free2_domain_p2 <= free2_domain_p1;
  end

  // No head is clear, and no UPD granted, while its row is held
  bit            grant_held;
  logic [ND-1:0] clear_held;

  always_comb begin
    grant_held = 1'b0;
    clear_held = '0;
    for (int e = 0; e < NE; e++) begin
      if (held[e] && grant_upd != '0 && held_addr[e] == grant_addr) grant_held = 1'b1;
      for (int d = 0; d < ND; d++)
        if (held[e] && cand_upd[d] && hz_clear[d] && held_addr[e] == cand_addr[d*AW+:AW]) clear_held[d] = 1'b1;
    end
  end

  a_grant_free: assert property (@(posedge clk) disable iff (!rst_n) !grant_held);
  a_clear_free: assert property (@(posedge clk) disable iff (!rst_n) clear_held == '0);

  a_alloc_open: assert property (@(posedge clk) disable iff (!rst_n) (grant_upd != '0) |-> !held[alloc_ent]);
  a_free_held: assert property (@(posedge clk) disable iff (!rst_n) wr_ent_free_valid |-> held[wr_ent_free_idx]);
  a_free2_held: assert property (@(posedge clk) disable iff (!rst_n) rob_ent_free_valid |-> held[rob_ent_free_idx]);
  a_free_once: assert property (@(posedge clk) disable iff (!rst_n)
      (wr_ent_free_valid && rob_ent_free_valid) |-> (wr_ent_free_idx != rob_ent_free_idx));
  a_free_domain: assert property (@(posedge clk) disable iff (!rst_n)
      ent_free_valid |-> (ent_free_domain == free_domain_p2));
  a_free2_domain: assert property (@(posedge clk) disable iff (!rst_n)
      ent_free2_valid |-> (ent_free2_domain == free2_domain_p2));

  // Entry maxima hold while ENT_MAX stays
  bit over_max;
  always_comb begin
    over_max = 1'b0;
    for (int d = 0; d < ND; d++) if (held_count[d] > int'(regs_d_ent_max[d*CW+:CW])) over_max = 1'b1;
  end

  a_ent_max: assert property (@(posedge clk) disable iff (!rst_n) $stable(regs_d_ent_max) |-> !over_max);

  // A head blocked on a row is released three cycles after the row's free
  // reaches the port
  generate
    for (genvar gd = 0; gd < ND; gd++) begin : g_domain
      wire [AW-1:0] addr = cand_addr[gd*AW+:AW];
      wire blocked = cand_upd[gd] && !cand_new[gd] && hz_block_q[gd];
      wire freed = (wr_ent_free_valid && ent_valid[wr_ent_free_idx] && ent_addr[wr_ent_free_idx] == addr) ||
                   (rob_ent_free_valid && ent_valid[rob_ent_free_idx] && ent_addr[rob_ent_free_idx] == addr);
      a_release: assert property (@(posedge clk) disable iff (!rst_n)
          (blocked && freed) |-> ##3 !(hz_block_q[gd] && cand_upd[gd] && !cand_new[gd] && addr == $past(addr, 3)));

      c_blocked_released: cover property (@(posedge clk) disable iff (!rst_n) blocked && freed);
    end
  endgenerate

  // Turn holder waiting for entries
  c_entry_claim: cover property (@(posedge clk) disable iff (!rst_n) ent_claim);

endmodule

bind emp_sched emp_sched_upd_chk #(
    .ND(NUM_DOMAINS),
    .NE(NUM_ENTS),
    .EW(ENT_W),
    .CW(ENT_CNT_W),
    .AW(ADDR_W - 2)
) u_upd_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_d_ent_max    (regs_d_ent_max),
    .wr_ent_free_valid (wr_ent_free_valid),
    .wr_ent_free_idx   (wr_ent_free_idx),
    .rob_ent_free_valid(rob_ent_free_valid),
    .rob_ent_free_idx  (rob_ent_free_idx),
    .grant_row_dom     (grant_row_dom),
    .cand_upd          (cand_upd),
    .cand_new          (cand_new),
    .cand_addr         (cand_addr),
    .alloc_ent         (alloc_ent),
    .grant_q           (u_upd.grant_q),
    .grant_addr_q      (u_upd.grant_addr_q),
    .ent_valid         (u_upd.ent_valid),
    .ent_addr          (u_upd.ent_addr),
    .ent_free_valid    (ent_free_valid),
    .ent_free_domain   (ent_free_domain),
    .ent_free2_valid   (ent_free2_valid),
    .ent_free2_domain  (ent_free2_domain),
    .hz_block_q        (u_upd.hz_block_q),
    .hz_clear          (hz_clear),
    .ent_claim         (ent_claim)
);
