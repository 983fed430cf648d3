// Formal properties of emp_sched, bound into the unit.
module emp_sched_fv (
    input logic       clk,
    input logic       rst_n,
    input logic       dfetch_rd_valid,
    input logic       sched_dfetch_rd_ready,
    input logic [2:0] dfetch_rd_domain,
    input logic [7:0] sched_dfetch_room,
    input logic       idx_rd_valid,
    input logic       sched_idx_rd_ready,
    input logic [2:0] idx_rd_domain,
    input logic [7:0] sched_idx_room,
    input logic [7:0] grant_row_dom,
    input logic [7:0] grant_ctl_dom,
    input logic [7:0] line_fit_all,
    input logic [7:0] tag_fit_all,
    input logic [7:0] ent_fit_all,
    input logic [7:0] hz_clear,
    input logic [7:0] ctl_fit_all
);

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    // emp_dfetch and emp_idx offer a read only for a domain whose room bit
    // was set in the cycle before, and hold an offer until it is taken
    logic [7:0] dfetch_room_q;
    logic [7:0] idx_room_q;
    logic       dfetch_wait_q;
    logic       idx_wait_q;

    always_ff @(posedge clk) begin
        dfetch_room_q <= rst_n ? sched_dfetch_room : '0;
        idx_room_q    <= rst_n ? sched_idx_room : '0;
        dfetch_wait_q <= rst_n && dfetch_rd_valid && !sched_dfetch_rd_ready;
        idx_wait_q    <= rst_n && idx_rd_valid && !sched_idx_rd_ready;
    end

    always_comb begin
        if (dfetch_rd_valid && !dfetch_wait_q) assume (dfetch_room_q[dfetch_rd_domain]);
        if (idx_rd_valid && !idx_wait_q) assume (idx_room_q[idx_rd_domain]);
    end

    // Such an offer is taken in the cycle it is made
    a_dfetch_taken: assert property (@(posedge clk) disable iff (!rst_n)
        !dfetch_rd_valid || sched_dfetch_rd_ready);
    a_idx_taken: assert property (@(posedge clk) disable iff (!rst_n)
        !idx_rd_valid || sched_idx_rd_ready);

    // A grant goes only where the quota counters allow it
    wire [15:0] grants = {grant_row_dom, grant_ctl_dom};

    a_one_grant: assert property (@(posedge clk) disable iff (!rst_n) (grants & (grants - 1'b1)) == '0);
    a_row_fits: assert property (@(posedge clk) disable iff (!rst_n)
        (grant_row_dom & ~(line_fit_all & tag_fit_all & ent_fit_all)) == '0);
    a_row_clear: assert property (@(posedge clk) disable iff (!rst_n) (grant_row_dom & ~hz_clear) == '0);
    a_ctl_fits: assert property (@(posedge clk) disable iff (!rst_n)
        (grant_ctl_dom & ~ctl_fit_all) == '0);

endmodule

bind emp_sched emp_sched_fv u_sched_fv (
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
    .grant_row_dom        (grant_row_dom),
    .grant_ctl_dom        (grant_ctl_dom),
    .line_fit_all         (line_fit_all),
    .tag_fit_all          (tag_fit_all),
    .ent_fit_all          (ent_fit_all),
    .hz_clear             (hz_clear),
    .ctl_fit_all          (ctl_fit_all)
);
