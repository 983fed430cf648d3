// One-read, one-write RAM wrapper. Read data appears the cycle after the read
// and holds until the next read, and a read of the address being written in
// the same cycle returns the old contents. Contents are not reset. With
// EMP_ASAP7_MACROS, arrays over 4,096 bits become tiles of ASAP7 fakeregfile
// macros and smaller ones stay in flops.
module emp_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [WIDTH-1:0]  rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [WIDTH-1:0]  wdata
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
                if (re) begin
                    rdata <= mem[raddr];
                end
                if (we) begin
                    mem[waddr] <= wdata;
                end
            end
        end
    endgenerate

`ifdef EMP_ASAP7_MACROS
    // Tile choice
    // The shallowest macro that covers DEPTH, or 128 words tiled in depth.
    localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam TILE_ADDR_W = (TILE_DEPTH == 32) ? 5 : (TILE_DEPTH == 64) ? 6 : 7;
    localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam FULL_W = COLS * TILE_WIDTH;
    localparam ROW_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
    localparam FULL_ADDR_W = TILE_ADDR_W + ROW_W;

    generate
        if (USE_MACRO) begin : g_macro
            reg  [FULL_ADDR_W-1:0] raddr_full;
            reg  [FULL_ADDR_W-1:0] waddr_full;
            reg  [FULL_W-1:0]      wdata_full;
            wire [FULL_W-1:0]      wmask_full = {FULL_W{1'b1}};
            wire [FULL_W-1:0]      tile_rdata [0:ROWS-1];

            // Zero padding
            always @(*) begin
                raddr_full             = {FULL_ADDR_W{1'b0}};
                raddr_full[ADDR_W-1:0] = raddr;
                waddr_full             = {FULL_ADDR_W{1'b0}};
                waddr_full[ADDR_W-1:0] = waddr;
                wdata_full             = {FULL_W{1'b0}};
                wdata_full[WIDTH-1:0]  = wdata;
            end

            wire [ROW_W-1:0] rrow = raddr_full[TILE_ADDR_W+:ROW_W];
            wire [ROW_W-1:0] wrow = waddr_full[TILE_ADDR_W+:ROW_W];

            // We read only the addressed row of tiles and keep its number
            // until the next read. The macros are taken to hold their output
            // between reads and to return the old row on a collision, as the
            // compiled register files they stand for do.
            reg  [ROW_W-1:0]       rrow_q;

            always @(posedge clk) begin
                if (re) begin
                    rrow_q <= rrow;
                end
            end

            genvar row;
            genvar col;
            for (row = 0; row < ROWS; row = row + 1) begin : g_row
                localparam [ROW_W-1:0] ROW_ID = row;
                wire tile_re = re && (rrow == ROW_ID);
                wire tile_we = we && (wrow == ROW_ID);

                for (col = 0; col < COLS; col = col + 1) begin : g_col
                    if (TILE_DEPTH == 32) begin : g_32x46
                        fakeregfile_32x46 u_macro (
                            .rclk     (clk),
                            .ren_in   (tile_re),
                            .raddr_in (raddr_full[TILE_ADDR_W-1:0]),
                            .rdata_out(tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                            .wclk     (clk),
                            .wen_in   (tile_we),
                            .waddr_in (waddr_full[TILE_ADDR_W-1:0]),
                            .wdata_in (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
                            .wmask_in (wmask_full[col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end else if (TILE_DEPTH == 64) begin : g_64x64
                        fakeregfile_64x64 u_macro (
                            .rclk     (clk),
                            .ren_in   (tile_re),
                            .raddr_in (raddr_full[TILE_ADDR_W-1:0]),
                            .rdata_out(tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                            .wclk     (clk),
                            .wen_in   (tile_we),
                            .waddr_in (waddr_full[TILE_ADDR_W-1:0]),
                            .wdata_in (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
                            .wmask_in (wmask_full[col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end else begin : g_128x64
                        fakeregfile_128x64 u_macro (
                            .rclk     (clk),
                            .ren_in   (tile_re),
                            .raddr_in (raddr_full[TILE_ADDR_W-1:0]),
                            .rdata_out(tile_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                            .wclk     (clk),
                            .wen_in   (tile_we),
                            .waddr_in (waddr_full[TILE_ADDR_W-1:0]),
                            .wdata_in (wdata_full[col*TILE_WIDTH+:TILE_WIDTH]),
                            .wmask_in (wmask_full[col*TILE_WIDTH+:TILE_WIDTH])
                        );
                    end
                end
            end

            // Read data
            // Pad bits past WIDTH come out of the last column and are dropped.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [FULL_W-1:0] rdata_full = tile_rdata[rrow_q];
            /* verilator lint_on UNUSEDSIGNAL */

            always @(*) begin
                rdata = rdata_full[WIDTH-1:0];
            end
        end
    endgenerate
`endif

endmodule
