// One-port RAM wrapper. Read data appears the cycle after a read and holds
// until the next read. Contents are not reset. With EMP_ASAP7_MACROS, arrays
// over 4,096 bits become tiles of ASAP7 fakeram macros and smaller ones stay
// in flops.
module emp_ram_1rw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output reg  [WIDTH-1:0]  rdata
);

`ifdef EMP_ASAP7_MACROS
    localparam FLOP_MAX_BITS = 4096;
    localparam USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS);
`else
    localparam USE_MACRO = 0;
`endif

    // Behavioural array
    generate
        if (!USE_MACRO) begin : g_flop
            reg [WIDTH-1:0] mem[0:DEPTH-1];

            always @(posedge clk) begin
                if (en) begin
                    if (we) begin
                        mem[addr] <= wdata;
                    end else begin
                        rdata <= mem[addr];
                    end
                end
            end
        end
    endgenerate

`ifdef EMP_ASAP7_MACROS
    // Tile choice
    // The shallowest macro that covers DEPTH, or 256 words tiled in depth.
    localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 256;
    localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 256;
    localparam TILE_ADDR_W = (TILE_DEPTH == 32) ? 5 : (TILE_DEPTH == 64) ? 6 : 8;
    localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam FULL_W = COLS * TILE_WIDTH;
    localparam ROW_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
    localparam FULL_ADDR_W = TILE_ADDR_W + ROW_W;

    generate
        if (USE_MACRO) begin : g_macro
            reg  [FULL_ADDR_W-1:0] addr_full;
            reg  [FULL_W-1:0]      wdata_full;
            wire [FULL_W-1:0]      tile_rdata [0:ROWS-1];
            wire                   read = en && !we;

            // Zero padding
            always @(*) begin
                addr_full             = {FULL_ADDR_W{1'b0}};
                addr_full[ADDR_W-1:0] = addr;
                wdata_full            = {FULL_W{1'b0}};
                wdata_full[WIDTH-1:0] = wdata;
            end

            wire [ROW_W-1:0] row_sel = addr_full[TILE_ADDR_W+:ROW_W];

            genvar row;
            genvar col;
            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                localparam [ROW_W-1:0] ROW_ID = row;
                wire tile_en = en && (row_sel == ROW_ID);

                for (col = 0; col < COLS; col = col + 1) begin : g_col
                    if (TILE_DEPTH == 32) begin : g_32x46
                        fakeram_32x46 u_macro (
                            .clk    (clk),
                            .ce_in  (tile_en),
                            .we_in  (we),
                            .addr_in(addr_full[TILE_ADDR_W-1:0]),
                            .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
                            .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end else if (TILE_DEPTH == 64) begin : g_64x256
                        fakeram7_64x256 u_macro (
                            .clk    (clk),
                            .ce_in  (tile_en),
                            .we_in  (we),
                            .addr_in(addr_full[TILE_ADDR_W-1:0]),
                            .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
                            .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end else begin : g_256x256
                        fakeram7_256x256 u_macro (
                            .clk    (clk),
                            .ce_in  (tile_en),
                            .we_in  (we),
                            .addr_in(addr_full[TILE_ADDR_W-1:0]),
                            .wd_in  (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
                            .rd_out (tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end
                end
            end

            // Read data hold
            // A one-port macro may change its output on a write, so we keep
            // the word read last in flops and return it after a write.
            reg               read_q;
            reg [ROW_W-1:0]   row_q;
            reg [WIDTH-1:0]   hold_q;

            // Pad bits past WIDTH come out of the last column and are dropped.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [FULL_W-1:0] rdata_full = tile_rdata[row_q];
            /* verilator lint_on UNUSEDSIGNAL */

            always @(posedge clk) begin
                read_q <= read;
                if (read) begin
                    row_q <= row_sel;
                end
                if (read_q) begin
                    hold_q <= rdata_full[WIDTH-1:0];
                end
            end

            always @(*) begin
                rdata = read_q ? rdata_full[WIDTH-1:0] : hold_q;
            end
        end
    endgenerate
`endif

endmodule
