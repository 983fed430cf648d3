// Quota counters of one read resource (tags or reorder lines) for every domain.
// We keep each domain's exact in-use count and derive its headroom to the
// maximum and its unused reservation, so the next cycle's fit checks already
// see this cycle's grant and returns. The free count and the shared pool take a
// grant's cost a cycle late, because the grant arrives late in the cycle, and
// the checks subtract it from the registered values. The pool may go negative
// when a reservation is raised while other domains hold the lines, and it then
// blocks pool draws until the lines come back.
module emp_sched_acct #(
    parameter CNT_W    = 10,
    parameter TOTAL    = 512,
    parameter CTL_NEED = 0,
    parameter DOMAINS  = 8,
    parameter DOMAIN_W = 3,
    parameter NEED_W   = 6
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [DOMAINS*CNT_W-1:0]    cfg_rsv,
    input  wire [DOMAINS*CNT_W-1:0]    cfg_max,
    input  wire                        free_valid,
    input  wire [DOMAIN_W-1:0]         free_domain,
    input  wire                        free2_valid,
    input  wire [DOMAIN_W-1:0]         free2_domain,
    input  wire [DOMAINS*NEED_W-1:0]   row_need,
    input  wire [DOMAINS-1:0]          grant_row,
    input  wire [DOMAINS-1:0]          grant_ctl,
    output wire [DOMAINS-1:0]          row_in_max,
    output wire [DOMAINS-1:0]          row_ctl_in_max,
    output wire [DOMAINS-1:0]          row_fit_all,
    output wire [DOMAINS-1:0]          row_fit_rsv,
    output wire [DOMAINS-1:0]          ctl_fit_all,
    output wire [DOMAINS-1:0]          ctl_fit_rsv
);

    localparam SUM_W = CNT_W + 2;

    localparam [SUM_W-1:0] TOTAL_COUNT = TOTAL;
    localparam [SUM_W-1:0] CTL_COUNT = CTL_NEED;

    // Registered counts
    wire       [CNT_W-1:0]           used      [0:DOMAINS-1];
    wire signed [SUM_W-1:0]          room      [0:DOMAINS-1];
    wire       [CNT_W-1:0]           left      [0:DOMAINS-1];
    reg        [CNT_W-1:0]           free_base;
    reg signed [SUM_W-1:0]           pool_base;
    reg        [CNT_W-1:0]           last_amount;
    reg        [SUM_W-1:0]           last_cost;

    // Next-state candidates per domain
    reg        [CNT_W-1:0]           used_base [0:DOMAINS-1];
    reg        [CNT_W-1:0]           used_next [0:DOMAINS-1];
    reg signed [SUM_W-1:0]           room_next [0:DOMAINS-1];
    reg        [CNT_W-1:0]           left_next [0:DOMAINS-1];
    reg        [SUM_W-1:0]           left_base [0:DOMAINS-1];
    reg        [SUM_W-1:0]           cost      [0:DOMAINS-1];
    reg        [SUM_W-1:0]           left_base_sum;
    reg        [SUM_W-1:0]           grant_amount;
    reg        [SUM_W-1:0]           grant_cost;
    reg        [CNT_W-1:0]           free_base_next;
    reg signed [SUM_W-1:0]           pool_base_next;

    reg signed [SUM_W-1:0]           rsv_s;
    reg signed [SUM_W-1:0]           max_s;
    reg signed [SUM_W-1:0]           base_s;
    reg signed [SUM_W-1:0]           need_s;
    reg signed [SUM_W-1:0]           ctl_s;
    reg signed [SUM_W-1:0]           left_row_s;
    reg signed [SUM_W-1:0]           left_ctl_s;
    reg signed [SUM_W-1:0]           left_ng_s;
    reg        [SUM_W-1:0]           left_row;
    reg        [SUM_W-1:0]           left_ctl;
    reg        [1:0]                 returned;

    // Both return ports may name the same domain in one cycle
    wire [1:0] return_count = {1'b0, free_valid} + {1'b0, free2_valid};

    // Free count and pool with last cycle's grant taken off
    wire        [CNT_W-1:0] free_count = free_base - last_amount;
    wire signed [SUM_W-1:0] pool       = pool_base - $signed(last_cost);

    integer d;

    // Next counts, with the grant applied last because it arrives late
    always @(*) begin
        left_base_sum = {SUM_W{1'b0}};
        grant_amount  = {SUM_W{1'b0}};
        grant_cost    = {SUM_W{1'b0}};
        ctl_s         = $signed(CTL_COUNT);
        for (d = 0; d < DOMAINS; d = d + 1) begin
            returned     = {1'b0, free_valid && (free_domain == d[DOMAIN_W-1:0])} +
                           {1'b0, free2_valid && (free2_domain == d[DOMAIN_W-1:0])};
            used_base[d] = used[d] - {{(CNT_W-2){1'b0}}, returned};
            rsv_s        = $signed({2'b00, cfg_rsv[d*CNT_W+:CNT_W]});
            max_s        = $signed({2'b00, cfg_max[d*CNT_W+:CNT_W]});
            base_s       = $signed({2'b00, used_base[d]});
            need_s       = $signed({{(SUM_W-NEED_W){1'b0}}, row_need[d*NEED_W+:NEED_W]});

            left_ng_s    = rsv_s - $signed({2'b00, used[d]}) + $signed({{(SUM_W-2){1'b0}}, returned});
            left_row_s   = left_ng_s - need_s;
            left_ctl_s   = left_ng_s - ctl_s;
            left_base[d] = left_ng_s[SUM_W-1] ? {SUM_W{1'b0}} : left_ng_s;
            left_row     = left_row_s[SUM_W-1] ? {SUM_W{1'b0}} : left_row_s;
            left_ctl     = left_ctl_s[SUM_W-1] ? {SUM_W{1'b0}} : left_ctl_s;
            left_base_sum = left_base_sum + left_base[d];

            if (grant_row[d]) begin
                used_next[d] = used_base[d] + need_s[CNT_W-1:0];
                room_next[d] = max_s - base_s - need_s;
                left_next[d] = left_row[CNT_W-1:0];
                cost[d]      = need_s + left_row - left_base[d];
            end else if (grant_ctl[d]) begin
                used_next[d] = used_base[d] + CTL_COUNT[CNT_W-1:0];
                room_next[d] = max_s - base_s - ctl_s;
                left_next[d] = left_ctl[CNT_W-1:0];
                cost[d]      = CTL_COUNT + left_ctl - left_base[d];
            end else begin
                used_next[d] = used_base[d];
                room_next[d] = max_s - base_s;
                left_next[d] = left_base[d][CNT_W-1:0];
                cost[d]      = {SUM_W{1'b0}};
            end

            if (grant_row[d]) begin
                grant_amount = grant_amount | need_s;
            end
            if (grant_ctl[d]) begin
                grant_amount = grant_amount | CTL_COUNT;
            end
            grant_cost = grant_cost | cost[d];
        end

        free_base_next = free_count + {{(CNT_W-2){1'b0}}, return_count};
        pool_base_next = $signed({2'b00, free_count}) + $signed({{(SUM_W-2){1'b0}}, return_count})
                       - $signed(left_base_sum);
    end

    // Counter registers
    genvar g;
    generate
        for (g = 0; g < DOMAINS; g = g + 1) begin : g_count
            reg        [CNT_W-1:0] used_q;
            reg signed [SUM_W-1:0] room_q;
            reg        [CNT_W-1:0] left_q;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    used_q <= {CNT_W{1'b0}};
                    room_q <= {SUM_W{1'b0}};
                    left_q <= {CNT_W{1'b0}};
                end else begin
                    used_q <= used_next[g];
                    room_q <= room_next[g];
                    left_q <= left_next[g];
                end
            end

            assign used[g] = used_q;
            assign room[g] = room_q;
            assign left[g] = left_q;
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            free_base   <= TOTAL_COUNT[CNT_W-1:0];
            pool_base   <= {SUM_W{1'b0}};
            last_amount <= {CNT_W{1'b0}};
            last_cost   <= {SUM_W{1'b0}};
        end else begin
            free_base   <= free_base_next;
            pool_base   <= pool_base_next;
            last_amount <= grant_amount[CNT_W-1:0];
            last_cost   <= grant_cost;
        end
    end

    // Fit checks against the registered counts
    generate
        for (g = 0; g < DOMAINS; g = g + 1) begin : g_fit
            wire        [NEED_W-1:0] need = row_need[g*NEED_W+:NEED_W];
            wire signed [SUM_W-1:0]  need_w = $signed({{(SUM_W-NEED_W){1'b0}}, need});
            wire signed [SUM_W-1:0]  left_w = $signed({2'b00, left[g]});
            wire signed [SUM_W-1:0]  ctl_w = $signed(CTL_COUNT);
            wire                     row_zero = (need == {NEED_W{1'b0}});
            wire                     row_max_ok = row_zero || (need_w <= room[g]);
            wire                     both_max_ok = (need_w + ctl_w) <= room[g];
            wire                     row_rsv_ok = row_zero || (need_w <= left_w);
            wire                     row_pool_ok = (need_w - left_w) <= pool;
            wire                     ctl_max_ok = (CTL_NEED == 0) || (ctl_w <= room[g]);
            wire                     ctl_rsv_ok = (CTL_NEED == 0) || (ctl_w <= left_w);
            wire                     ctl_pool_ok = (ctl_w - left_w) <= pool;

            assign row_in_max[g]     = row_max_ok;
            assign row_ctl_in_max[g] = both_max_ok;
            assign row_fit_rsv[g] = row_max_ok && row_rsv_ok;
            assign row_fit_all[g] = row_max_ok && (row_rsv_ok || row_pool_ok);
            assign ctl_fit_rsv[g] = ctl_max_ok && ctl_rsv_ok;
            assign ctl_fit_all[g] = ctl_max_ok && (ctl_rsv_ok || ctl_pool_ok);
        end
    endgenerate

endmodule
