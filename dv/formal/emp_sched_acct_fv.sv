// Formal properties of the quota counters of emp_sched, bound into the unit.
module emp_sched_acct_fv (
    clk,
    rst_n,
    cfg_rsv,
    cfg_max,
    free_valid,
    free_domain,
    free2_valid,
    free2_domain,
    row_need,
    grant_row,
    grant_ctl,
    row_fit_all,
    ctl_fit_all,
    used,
    room,
    left,
    free_count,
    pool
);

`include "emp_defs.vh"

    parameter CNT_W    = LINE_CNT_W;
    parameter TOTAL    = ROB_LINES;
    parameter CTL_NEED = 0;

    localparam NEED_W = ROW_LINES_W;

    input logic                          clk;
    input logic                          rst_n;
    input logic [NUM_DOMAINS*CNT_W-1:0]  cfg_rsv;
    input logic [NUM_DOMAINS*CNT_W-1:0]  cfg_max;
    input logic                          free_valid;
    input logic [DOMAIN_W-1:0]           free_domain;
    input logic                          free2_valid;
    input logic [DOMAIN_W-1:0]           free2_domain;
    input logic [NUM_DOMAINS*NEED_W-1:0] row_need;
    input logic [NUM_DOMAINS-1:0]        grant_row;
    input logic [NUM_DOMAINS-1:0]        grant_ctl;
    input logic [NUM_DOMAINS-1:0]        row_fit_all;
    input logic [NUM_DOMAINS-1:0]        ctl_fit_all;
    input logic [CNT_W-1:0]              used [NUM_DOMAINS];
    input logic signed [CNT_W+1:0]       room [NUM_DOMAINS];
    input logic [CNT_W-1:0]              left [NUM_DOMAINS];
    input logic [CNT_W-1:0]              free_count;
    input logic signed [CNT_W+1:0]       pool;

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    // emp_regs: quotas are written only while the domain is idle, and a
    // write that breaks the quota rules is refused
    logic [15:0] rsv_sum;

    always_comb begin
        rsv_sum = '0;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            rsv_sum = rsv_sum + cfg_rsv[d*CNT_W+:CNT_W];
            assume (cfg_max[d*CNT_W+:CNT_W] >= MAX_ROW_LINES && cfg_max[d*CNT_W+:CNT_W] <= TOTAL);
            assume (cfg_rsv[d*CNT_W+:CNT_W] <= cfg_max[d*CNT_W+:CNT_W]);
        end
        assume (rsv_sum <= TOTAL);
    end

    a_config_static: assume property (@(posedge clk) init || {cfg_rsv, cfg_max} == $past({cfg_rsv, cfg_max}));

    // emp_sched: one grant per cycle, of at most a row's need, only where
    // the fit outputs allow it
    always_comb begin
        assume (({grant_row, grant_ctl} & ({grant_row, grant_ctl} - 1'b1)) == '0);
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            assume (row_need[d*NEED_W+:NEED_W] <= MAX_ROW_LINES);
            if (grant_row[d]) assume (row_fit_all[d]);
            if (grant_ctl[d]) assume (ctl_fit_all[d]);
        end
    end

    // emp_rdq, emp_cache and emp_rob return only what the domain was
    // granted, and both ports may return to one domain in the same cycle
    logic [CNT_W-1:0] held [NUM_DOMAINS];
    logic [1:0]       returns [NUM_DOMAINS];
    logic             return_ok;

    always_comb begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            returns[d] = {1'b0, free_valid && free_domain == d} + {1'b0, free2_valid && free2_domain == d};
        end
    end

    always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            for (int d = 0; d < NUM_DOMAINS; d++) held[d] <= '0;
        end else begin
            for (int d = 0; d < NUM_DOMAINS; d++) begin
                held[d] <= held[d]
                         + (grant_row[d] ? row_need[d*NEED_W+:NEED_W] : '0)
                         + (grant_ctl[d] ? CTL_NEED[CNT_W-1:0] : '0)
                         - returns[d];
            end
        end
    end

    always_comb begin
        return_ok = 1'b1;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (returns[d] > held[d]) return_ok = 1'b0;
        end
        assume (return_ok);
    end

    // Counts in use against the maxima, the total and the grants
    logic over_max;
    logic underflow;
    logic inexact;

    always_comb begin
        over_max  = 1'b0;
        underflow = 1'b0;
        inexact   = 1'b0;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (used[d] > cfg_max[d*CNT_W+:CNT_W]) over_max = 1'b1;
            if (returns[d] > used[d]) underflow = 1'b1;
            if (used[d] != held[d]) inexact = 1'b1;
        end
    end

    a_within_max: assert property (@(posedge clk) disable iff (!rst_n) !over_max);
    a_within_total: assert property (@(posedge clk) disable iff (!rst_n) free_count <= TOTAL);
    a_no_underflow: assert property (@(posedge clk) disable iff (!rst_n) !underflow);
    a_exact: assert property (@(posedge clk) disable iff (!rst_n) !inexact);

    // Invariants that make the counts inductive. The derived registers of
    // each domain follow its count, and the free count and the pool follow
    // the sums over all domains. Room, reservation left and pool come out of
    // reset as zero and are formed from the counts from the next cycle on.
    // They are built only at the reduced size, because the full-size BMC
    // does not need them and slows down with them.
    localparam LEMMAS = (NUM_DOMAINS <= 2);

    generate
        if (LEMMAS) begin : g_lemmas
            logic settled;

            always_ff @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    settled <= 1'b0;
                end else begin
                    settled <= 1'b1;
                end
            end

            logic [CNT_W+3:0] used_sum;
            logic [CNT_W+3:0] left_sum;
            logic             derived_ok;
            logic             room_zero;

            always_comb begin
                used_sum   = '0;
                left_sum   = '0;
                derived_ok = 1'b1;
                room_zero  = 1'b1;
                for (int d = 0; d < NUM_DOMAINS; d++) begin
                    used_sum = used_sum + used[d];
                    left_sum = left_sum + left[d];
                    if (room[d] != '0) room_zero = 1'b0;
                    if (room[d] != $signed({2'b00, cfg_max[d*CNT_W+:CNT_W]}) - $signed({2'b00, used[d]})) derived_ok = 1'b0;
                    if (left[d] != (cfg_rsv[d*CNT_W+:CNT_W] > used[d] ? cfg_rsv[d*CNT_W+:CNT_W] - used[d] : '0)) derived_ok = 1'b0;
                end
            end

            l_fresh: assert property (@(posedge clk) disable iff (!rst_n)
                settled || (used_sum == '0 && left_sum == '0 && room_zero && free_count == TOTAL && pool == '0));
            l_derived: assert property (@(posedge clk) disable iff (!rst_n) !settled || derived_ok);
            l_total: assert property (@(posedge clk) disable iff (!rst_n) used_sum + free_count == TOTAL);
            l_pool: assert property (@(posedge clk) disable iff (!rst_n)
                !settled || pool == $signed({2'b00, free_count}) - $signed(left_sum[CNT_W+1:0]));
            l_pool_min: assert property (@(posedge clk) disable iff (!rst_n) pool >= 0);
        end
    endgenerate

endmodule

bind emp_sched_acct emp_sched_acct_fv #(
    .CNT_W   (CNT_W),
    .TOTAL   (TOTAL),
    .CTL_NEED(CTL_NEED)
) u_acct_fv (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_rsv     (cfg_rsv),
    .cfg_max     (cfg_max),
    .free_valid  (free_valid),
    .free_domain (free_domain),
    .free2_valid (free2_valid),
    .free2_domain(free2_domain),
    .row_need    (row_need),
    .grant_row   (grant_row),
    .grant_ctl   (grant_ctl),
    .row_fit_all (row_fit_all),
    .ctl_fit_all (ctl_fit_all),
    .used        (used),
    .room        (room),
    .left        (left),
    .free_count  (free_count),
    .pool        (pool)
);
