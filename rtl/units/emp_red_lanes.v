// Accumulator banks and the 32 adder lanes of the reduction unit. A chunk at
// the adder input meets its partial from the bank of its part, or from the
// adder output or the write-through register when that partial is still on
// its way to the bank. Results go back to the bank four cycles later.
module emp_red_lanes (
    clk,
    rst_n,
    add_valid,
    add_first,
    add_max,
    add_addr,
    add_data,
    result_write,
    result_addr,
    bank_we,
    bank_waddr,
    bank_read,
    bank_raddr,
    bank_rdata,
    through_data
);

    `include "emp_defs.vh"

    localparam ACC_ADDR_W = DOMAIN_W + CHUNK_ID_W;
    localparam ACC_DEPTH = NUM_DOMAINS * CHUNKS_PER_ROW;
    localparam FWD_ADDR_W = 2 + ACC_ADDR_W;

    input wire clk;
    input wire rst_n;

    // Adder input stage
    input wire add_valid;
    input wire add_first;
    input wire add_max;
    input wire [FWD_ADDR_W-1:0] add_addr;
    input wire [CHUNK_W-1:0] add_data;

    // Adder output stage
    input wire result_write;
    input wire [FWD_ADDR_W-1:0] result_addr;

    // Bank write ports, a copy of the adder output stage per bank
    input wire [PARTIALS-1:0] bank_we;
    input wire [PARTIALS*ACC_ADDR_W-1:0] bank_waddr;

    // Bank read ports, shared by the lanes and the finish slot copies
    input wire [PARTIALS-1:0] bank_read;
    input wire [PARTIALS*ACC_ADDR_W-1:0] bank_raddr;
    output wire [PARTIALS*CHUNK_W-1:0] bank_rdata;

    // Results a cycle after the adder output
    output reg [CHUNK_W-1:0] through_data;

    localparam [FP_W-1:0] POS_ZERO = 32'h0000_0000;
    localparam [FP_W-1:0] NEG_ZERO = 32'h8000_0000;

    wire [1:0]            add_part    = add_addr[FWD_ADDR_W-1:ACC_ADDR_W];
    wire [CHUNK_W-1:0]    lane_result;

    // Banks, one per partial
    genvar part;
    generate
        for (part = 0; part < PARTIALS; part = part + 1) begin : g_bank
            emp_ram_1r1w #(
                .WIDTH (CHUNK_W),
                .DEPTH (ACC_DEPTH),
                .ADDR_W(ACC_ADDR_W)
            ) u_acc (
                .clk  (clk),
                .re   (bank_read[part]),
                .raddr(bank_raddr[part*ACC_ADDR_W+:ACC_ADDR_W]),
                .rdata(bank_rdata[part*CHUNK_W+:CHUNK_W]),
                .we   (bank_we[part]),
                .waddr(bank_waddr[part*ACC_ADDR_W+:ACC_ADDR_W]),
                .wdata(lane_result)
            );
        end
    endgenerate

    // Forwarding
    // The chunk four items ahead is on the adder output and the one five
    // ahead is being written, so neither is in the RAM data yet.
    reg                  through_valid;
    reg [FWD_ADDR_W-1:0] through_addr;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            through_valid <= 1'b0;
        end else begin
            through_valid <= result_write;
        end
    end

    always @(posedge clk) begin
        through_addr <= result_addr;
        through_data <= lane_result;
    end

    wire fwd_adder = result_write && (result_addr == add_addr);
    wire fwd_write = through_valid && (through_addr == add_addr);
    wire [CHUNK_W-1:0] acc_word = fwd_adder ? lane_result :
                                  fwd_write ? through_data : bank_rdata[add_part*CHUNK_W +: CHUNK_W];

    // Lanes
    wire [LANES-1:0] lane_valid_unused;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [FP_W-1:0] x    = add_data[lane*FP_W +: FP_W];
            wire [FP_W-1:0] acc  = acc_word[lane*FP_W +: FP_W];
            wire [FP_W-1:0] peer = add_first ? x : acc;
            wire [FP_W-1:0] larger;

            emp_red_max u_max (
                .a     (x),
                .b     (peer),
                .larger(larger)
            );

            // Max passes through the adder with -0, the first sum row adds +0
            emp_fp32_add u_add (
                .clk      (clk),
                .rst_n    (rst_n),
                .in_valid (add_valid),
                .a        (add_max ? larger : x),
                .b        (add_max ? NEG_ZERO : (add_first ? POS_ZERO : acc)),
                .out_valid(lane_valid_unused[lane]),
                .sum      (lane_result[lane*FP_W+:FP_W])
            );
        end
    endgenerate

endmodule
