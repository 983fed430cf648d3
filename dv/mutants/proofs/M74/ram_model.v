// emp_ram_1r1w for the M74 proof
module emp_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [WIDTH-1:0]  rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [WIDTH-1:0]  wdata
);

    // Port values the RAM acts on
    wire [ADDR_W-1:0]           read_used  = re ? raddr : {ADDR_W{1'b0}};
    wire [ADDR_W+WIDTH-1:0]     write_used = we ? {waddr, wdata} : {(ADDR_W + WIDTH){1'b0}};
    wire [2*ADDR_W+WIDTH+1:0]   used       = {re, we, read_used, write_used};

    // The array below is shared by both copies, which is sound only while
    // they drive it alike. A bit of used & ~used is X exactly when that bit of
    // used is, and it is written this way because the frontend folds a
    // comparison of a signal with itself.
    always @* begin
        assert ((|(used & ~used)) === 1'b0);
    end

    emp_ram_array #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_array (
        .clk  (clk),
        .re   (re),
        .raddr(read_used),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(write_used[WIDTH-1:0])
    );

endmodule

(* blackbox *)
module emp_ram_array #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [WIDTH-1:0]  rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [WIDTH-1:0]  wdata
);
endmodule
