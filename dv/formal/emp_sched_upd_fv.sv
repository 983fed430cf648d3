// Formal properties of the update table at the reduced size (two domains, four
// entries, four rows), bound into emp_sched_upd.
module emp_sched_upd_fv #(
    parameter int ND = 2,
    parameter int NE = 4,
    parameter int EW = 2,
    parameter int AW = 2,
    parameter int DW = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ND-1:0]     cand_upd,
    input logic [ND-1:0]     cand_new,
    input logic [ND*AW-1:0]  cand_addr,
    input logic [ND-1:0]     grant_row_dom,
    input logic              wr_ent_free_valid,
    input logic [EW-1:0]     wr_ent_free_idx,
    input logic              rob_ent_free_valid,
    input logic [EW-1:0]     rob_ent_free_idx,
    input logic [ND-1:0]     hz_clear,
    input logic [ND-1:0]     hz_block_q,
    input logic [EW-1:0]     alloc_ent,
    input logic [NE-1:0]     ent_open,
    input logic              ent_free_valid,
    input logic [DW-1:0]     ent_free_domain,
    input logic              ent_free2_valid,
    input logic [DW-1:0]     ent_free2_domain,
    input logic [NE-1:0]     ent_valid,
    input logic [NE*AW-1:0]  ent_addr_flat
);

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    wire [ND-1:0] grant_upd = grant_row_dom & cand_upd;

    logic [AW-1:0] grant_addr;
    logic [DW-1:0] grant_domain;

    always_comb begin
        grant_addr   = '0;
        grant_domain = '0;
        for (int d = 0; d < ND; d++) begin
            if (grant_upd[d]) begin
                grant_addr   = grant_addr | cand_addr[d*AW+:AW];
                grant_domain = grant_domain | DW'(d);
            end
        end
    end

    // Rows held from the grant to the free at the port
    logic [NE-1:0] held;
    logic [AW-1:0] held_addr   [NE];
    logic [DW-1:0] held_domain [NE];

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            held <= '0;
        end else begin
            for (int e = 0; e < NE; e++) begin
                if ((wr_ent_free_valid && wr_ent_free_idx == EW'(e)) || (rob_ent_free_valid && rob_ent_free_idx == EW'(e)))
                    held[e] <= 1'b0;
                if (grant_upd != '0 && alloc_ent == EW'(e)) begin
                    held[e]        <= 1'b1;
                    held_addr[e]   <= grant_addr;
                    held_domain[e] <= grant_domain;
                end
            end
        end
    end

    // The candidates of the cycle before
    logic [ND-1:0]    prev_upd;
    logic [ND-1:0]    prev_grant;
    logic [ND*AW-1:0] prev_addr;

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            prev_upd   <= '0;
            prev_grant <= '0;
            prev_addr  <= '0;
        end else begin
            prev_upd   <= cand_upd;
            prev_grant <= grant_row_dom;
            prev_addr  <= cand_addr;
        end
    end

    // emp_sched_cand flags every UPD that was not the candidate in the cycle
    // before, and a granted domain has no candidate in the next cycle.
    // emp_sched grants one row a cycle, a UPD only while its head is clear
    // and an entry is free, and emp_wr and emp_rob free each held entry once.
    always_comb begin
        if (rst_n) begin
            assume ((grant_row_dom & (grant_row_dom - 1'b1)) == '0);
            assume ((grant_row_dom & ~hz_clear) == '0);
            assume (grant_upd == '0 || ent_open != '0);
            assume (!wr_ent_free_valid || held[wr_ent_free_idx]);
            assume (!rob_ent_free_valid || held[rob_ent_free_idx]);
            assume (!(wr_ent_free_valid && rob_ent_free_valid && wr_ent_free_idx == rob_ent_free_idx));
            for (int d = 0; d < ND; d++) begin
                assume (cand_upd[d] || !cand_new[d]);
                assume (!prev_grant[d] || !cand_upd[d]);
                if (cand_upd[d] && !(prev_upd[d] && cand_addr[d*AW+:AW] == prev_addr[d*AW+:AW])) assume (cand_new[d]);
            end
        end
    end

    // Addresses in the table are unique
    logic dup;

    always_comb begin
        dup = 1'b0;
        for (int a = 0; a < NE; a++) begin
            for (int b = a + 1; b < NE; b++) begin
                if (ent_valid[a] && ent_valid[b] && ent_addr_flat[a*AW+:AW] == ent_addr_flat[b*AW+:AW]) dup = 1'b1;
            end
        end
    end

    a_unique: assert property (@(posedge clk) disable iff (!rst_n) !dup);

    // No UPD is granted, and no head is clear, while its row is held
    logic grant_held;
    logic [ND-1:0] clear_held;

    always_comb begin
        grant_held = 1'b0;
        clear_held = '0;
        for (int e = 0; e < NE; e++) begin
            if (grant_upd != '0 && held[e] && held_addr[e] == grant_addr) grant_held = 1'b1;
            for (int d = 0; d < ND; d++) begin
                if (cand_upd[d] && hz_clear[d] && held[e] && held_addr[e] == cand_addr[d*AW+:AW]) clear_held[d] = 1'b1;
            end
        end
    end

    a_grant_free: assert property (@(posedge clk) disable iff (!rst_n) !grant_held);
    a_clear_free: assert property (@(posedge clk) disable iff (!rst_n) clear_held == '0);

    // A UPD gets an entry that nobody holds
    a_alloc_open: assert property (@(posedge clk) disable iff (!rst_n) grant_upd == '0 || !held[alloc_ent]);

    // Every free is counted for the entry's own domain, two cycles later
    logic [DW-1:0] free_domain_p1;
    logic [DW-1:0] free_domain_p2;
    logic [DW-1:0] free2_domain_p1;
    logic [DW-1:0] free2_domain_p2;

    always_ff @(posedge clk) begin
        free_domain_p1  <= held_domain[wr_ent_free_idx];
        free_domain_p2  <= free_domain_p1;
        free2_domain_p1 <= held_domain[rob_ent_free_idx];
        free2_domain_p2 <= free2_domain_p1;
    end

    a_free_domain: assert property (@(posedge clk) disable iff (!rst_n)
        !ent_free_valid || ent_free_domain == free_domain_p2);
    a_free2_domain: assert property (@(posedge clk) disable iff (!rst_n)
        !ent_free2_valid || ent_free2_domain == free2_domain_p2);

    // A head blocked on a row is released three cycles after the row's free
    logic [ND-1:0]    release_p1;
    logic [ND-1:0]    release_p2;
    logic [ND-1:0]    release_p3;
    logic [ND*AW-1:0] release_addr_p1;
    logic [ND*AW-1:0] release_addr_p2;
    logic [ND*AW-1:0] release_addr_p3;
    logic [ND-1:0]    blocked_on_free;
    logic [ND-1:0]    still_blocked;

    always_comb begin
        for (int d = 0; d < ND; d++) begin
            blocked_on_free[d] = cand_upd[d] && !cand_new[d] && hz_block_q[d] &&
                ((wr_ent_free_valid && held_addr[wr_ent_free_idx] == cand_addr[d*AW+:AW]) ||
                 (rob_ent_free_valid && held_addr[rob_ent_free_idx] == cand_addr[d*AW+:AW]));
            still_blocked[d] = release_p3[d] && cand_upd[d] && !cand_new[d] && hz_block_q[d] &&
                               cand_addr[d*AW+:AW] == release_addr_p3[d*AW+:AW];
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            release_p1 <= '0;
            release_p2 <= '0;
            release_p3 <= '0;
        end else begin
            release_p1 <= blocked_on_free;
            release_p2 <= release_p1;
            release_p3 <= release_p2;
        end
    end

    always_ff @(posedge clk) begin
        release_addr_p1 <= cand_addr;
        release_addr_p2 <= release_addr_p1;
        release_addr_p3 <= release_addr_p2;
    end

    a_release: assert property (@(posedge clk) disable iff (!rst_n) still_blocked == '0);

    // Reachability at this size
    c_release: cover property (@(posedge clk) disable iff (!rst_n) release_p3 != '0);
    c_full: cover property (@(posedge clk) disable iff (!rst_n) ent_valid == '1);
    c_both_blocked: cover property (@(posedge clk) disable iff (!rst_n)
        hz_block_q == '1 && cand_upd == '1 && cand_addr[0+:AW] == cand_addr[AW+:AW]);

endmodule

bind emp_sched_upd emp_sched_upd_fv #(
    .ND(NUM_DOMAINS),
    .NE(NUM_ENTS),
    .EW(ENT_W),
    .AW(WORD_ADDR_W),
    .DW(DOMAIN_W)
) u_upd_fv (
    .clk               (clk),
    .rst_n             (rst_n),
    .cand_upd          (cand_upd),
    .cand_new          (cand_new),
    .cand_addr         (cand_addr),
    .grant_row_dom     (grant_row_dom),
    .wr_ent_free_valid (wr_ent_free_valid),
    .wr_ent_free_idx   (wr_ent_free_idx),
    .rob_ent_free_valid(rob_ent_free_valid),
    .rob_ent_free_idx  (rob_ent_free_idx),
    .hz_clear          (hz_clear),
    .hz_block_q        (hz_block_q),
    .alloc_ent         (alloc_ent),
    .ent_open          (ent_open),
    .ent_free_valid    (ent_free_valid),
    .ent_free_domain   (ent_free_domain),
    .ent_free2_valid   (ent_free2_valid),
    .ent_free2_domain  (ent_free2_domain),
    .ent_valid         (ent_valid),
    .ent_addr_flat     ({ent_addr[3], ent_addr[2], ent_addr[1], ent_addr[0]})
);
