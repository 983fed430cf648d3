// Behavioural model of the ASAP7 fakeram_32x46 macro (simulation only)
module fakeram_32x46 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 4:0] addr_in,
    input  wire [45:0] wd_in,
    output reg  [45:0] rd_out
);

    reg [45:0] mem[0:31];

    // The output holds in an idle cycle. After a write it is unknown,
    // because one-port macros differ there and the kit does not say.
    always @(posedge clk) begin
        if (ce_in && !we_in) begin
            rd_out <= mem[addr_in];
        end else if (ce_in) begin
            rd_out <= {46{1'bx}};
        end
        if (ce_in && we_in) begin
            mem[addr_in] <= wd_in;
        end
    end

endmodule
