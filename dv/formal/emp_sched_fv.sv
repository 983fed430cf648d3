// Formal properties of emp_sched, bound into the unit.
module emp_sched_fv (
    clk,
    rst_n,
    grant_row_dom,
    grant_ctl_dom,
    line_fit_all,
    tag_fit_all,
    ctl_fit_all
);

`include "emp_defs.vh"

    input logic                   clk;
    input logic                   rst_n;
    input logic [NUM_DOMAINS-1:0] grant_row_dom;
    input logic [NUM_DOMAINS-1:0] grant_ctl_dom;
    input logic [NUM_DOMAINS-1:0] line_fit_all;
    input logic [NUM_DOMAINS-1:0] tag_fit_all;
    input logic [NUM_DOMAINS-1:0] ctl_fit_all;

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    // A grant goes only where the quota counters allow it
    wire [2*NUM_DOMAINS-1:0] grants = {grant_row_dom, grant_ctl_dom};

    a_one_grant: assert property (@(posedge clk) disable iff (!rst_n) (grants & (grants - 1'b1)) == '0);
    a_row_fits: assert property (@(posedge clk) disable iff (!rst_n)
        (grant_row_dom & ~(line_fit_all & tag_fit_all)) == '0);
    a_ctl_fits: assert property (@(posedge clk) disable iff (!rst_n)
        (grant_ctl_dom & ~ctl_fit_all) == '0);

endmodule

bind emp_sched emp_sched_fv u_sched_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .grant_row_dom(grant_row_dom),
    .grant_ctl_dom(grant_ctl_dom),
    .line_fit_all (line_fit_all),
    .tag_fit_all  (tag_fit_all),
    .ctl_fit_all  (ctl_fit_all)
);
