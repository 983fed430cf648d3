// Per-domain queues of hits, replays and waiter errors on their way to the
// reorder buffer. Each domain owns four words of one line RAM; the heads are
// offered round robin by domain, and every write taken returns one tag.
module emp_cache_outq (
    clk,
    rst_n,
    lookup_reserve,
    lookup_domain,
    room_lookup,
    room_engine,
    wr_valid,
    wr_from_engine,
    wr_domain,
    wr_line,
    wr_row,
    wr_err,
    wr_data,
    cache_wr_valid,
    rob_cache_wr_ready,
    cache_wr_line,
    cache_wr_row,
    cache_wr_err,
    cache_wr_data,
    cache_tag_free_valid,
    cache_tag_free_domain
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    // Reservations
    input wire lookup_reserve;
    input wire [DOMAIN_W-1:0] lookup_domain;
    output wire [NUM_DOMAINS-1:0] room_lookup;
    output wire [NUM_DOMAINS-1:0] room_engine;

    // Writes, each with its place reserved
    input wire wr_valid;
    input wire wr_from_engine;
    input wire [DOMAIN_W-1:0] wr_domain;
    input wire [LINE_ID_W-1:0] wr_line;
    input wire [LINE_ID_W-1:0] wr_row;
    input wire wr_err;
    input wire [LINE_BITS-1:0] wr_data;

    // Writes into reorder lines
    output reg cache_wr_valid;
    input wire rob_cache_wr_ready;
    output reg [LINE_ID_W-1:0] cache_wr_line;
    output reg [LINE_ID_W-1:0] cache_wr_row;
    output reg cache_wr_err;
    output wire [LINE_BITS-1:0] cache_wr_data;

    output reg cache_tag_free_valid;
    output reg [DOMAIN_W-1:0] cache_tag_free_domain;

    localparam DEPTH = 4;
    localparam PTR_W = 2;
    localparam CNT_W = 3;
    localparam ENTRIES = NUM_DOMAINS * DEPTH;
    localparam ENTRY_W = DOMAIN_W + PTR_W;
    localparam META_W = 2 * LINE_ID_W + 1;

    genvar g;

    // Stage 1 leaves one place to the engine, so a reservation by each in one
    // cycle still fits.
    localparam [CNT_W-1:0] LOOKUP_MAX = DEPTH - 1;
    localparam [CNT_W-1:0] ENGINE_MAX = DEPTH;

    reg  [NUM_DOMAINS*CNT_W-1:0] reserved;
    reg  [NUM_DOMAINS*CNT_W-1:0] ready_cnt;
    reg  [NUM_DOMAINS*PTR_W-1:0] wr_ptr;
    reg  [NUM_DOMAINS*PTR_W-1:0] rd_ptr;
    reg  [ENTRIES*META_W-1:0]    meta;

    wire [NUM_DOMAINS-1:0]       has_data;
    wire [NUM_DOMAINS-1:0]       grant;
    wire                         any;

    // Head selection

    wire take = cache_wr_valid && rob_cache_wr_ready;
    wire load = any && (!cache_wr_valid || take);

    emp_rr_arb #(
        .N(NUM_DOMAINS)
    ) u_domain_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (has_data),
        .advance(load),
        .grant  (grant),
        .any    (any)
    );

    reg [DOMAIN_W-1:0] grant_domain;

    always @(*) begin : b_grant
        integer i;

        grant_domain = {DOMAIN_W{1'b0}};
        for (i = 0; i < NUM_DOMAINS; i = i + 1) begin
            if (grant[i]) begin
                grant_domain = grant_domain | i[DOMAIN_W-1:0];
            end
        end
    end

    wire [ENTRY_W-1:0] rd_entry = {grant_domain, rd_ptr[grant_domain*PTR_W +: PTR_W]};
    wire [ENTRY_W-1:0] wr_entry = {wr_domain, wr_ptr[wr_domain*PTR_W +: PTR_W]};

    // Line data

    emp_ram_1r1w #(
        .WIDTH (LINE_BITS),
        .DEPTH (ENTRIES),
        .ADDR_W(ENTRY_W)
    ) u_data_ram (
        .clk  (clk),
        .re   (load),
        .raddr(rd_entry),
        .rdata(cache_wr_data),
        .we   (wr_valid),
        .waddr(wr_entry),
        .wdata(wr_data)
    );

    always @(posedge clk) begin : b_meta
        integer i;

        for (i = 0; i < ENTRIES; i = i + 1) begin
            if (wr_valid && wr_entry == i[ENTRY_W-1:0]) begin
                meta[i*META_W+:META_W] <= {wr_line, wr_row, wr_err};
            end
        end
    end

    // Output register, held until emp_rob takes it

    reg [DOMAIN_W-1:0] out_domain;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            cache_wr_valid        <= 1'b0;
            cache_tag_free_valid  <= 1'b0;
            cache_tag_free_domain <= {DOMAIN_W{1'b0}};
        end else begin
            if (load) begin
                cache_wr_valid <= 1'b1;
            end else if (take) begin
                cache_wr_valid <= 1'b0;
            end
            cache_tag_free_valid <= take;
            if (take) begin
                cache_tag_free_domain <= out_domain;
            end
        end
    end

    always @(posedge clk) begin
        if (load) begin
            out_domain <= grant_domain;
            {cache_wr_line, cache_wr_row, cache_wr_err} <= meta[rd_entry*META_W +: META_W];
        end
    end

    // Counts per domain

    generate
        for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_domain
            wire [DOMAIN_W-1:0] id = g;
            wire                rsv_lookup = lookup_reserve && (lookup_domain == id);
            wire                rsv_engine = wr_valid && wr_from_engine && (wr_domain == id);
            wire                written = wr_valid && (wr_domain == id);
            wire                read = load && grant[g];

            assign has_data[g]    = (ready_cnt[g*CNT_W +: CNT_W] != {CNT_W{1'b0}});
            assign room_lookup[g] = (reserved[g*CNT_W +: CNT_W] < LOOKUP_MAX);
            assign room_engine[g] = (reserved[g*CNT_W +: CNT_W] < ENGINE_MAX);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    reserved[g*CNT_W +: CNT_W]  <= {CNT_W{1'b0}};
                    ready_cnt[g*CNT_W +: CNT_W] <= {CNT_W{1'b0}};
                    wr_ptr[g*PTR_W +: PTR_W]    <= {PTR_W{1'b0}};
                    rd_ptr[g*PTR_W +: PTR_W]    <= {PTR_W{1'b0}};
                end else begin
                    reserved[g*CNT_W +: CNT_W] <= reserved[g*CNT_W +: CNT_W] +
                                                  {{(CNT_W-1){1'b0}}, rsv_lookup} +
                                                  {{(CNT_W-1){1'b0}}, rsv_engine} -
                                                  {{(CNT_W-1){1'b0}}, read};
                    if (written && !read) begin
                        ready_cnt[g*CNT_W+:CNT_W] <= ready_cnt[g*CNT_W+:CNT_W] + 1'b1;
                    end else if (read && !written) begin
                        ready_cnt[g*CNT_W+:CNT_W] <= ready_cnt[g*CNT_W+:CNT_W] - 1'b1;
                    end
                    if (written) begin
                        wr_ptr[g*PTR_W+:PTR_W] <= wr_ptr[g*PTR_W+:PTR_W] + 1'b1;
                    end
                    if (read) begin
                        rd_ptr[g*PTR_W+:PTR_W] <= rd_ptr[g*PTR_W+:PTR_W] + 1'b1;
                    end
                end
            end
        end
    endgenerate

endmodule
