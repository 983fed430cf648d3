// Round-robin arbiter. The grant is combinational from req; the priority
// pointer moves past the winner only when advance is asserted.
module emp_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant,
    output wire         any
);

    reg  [N-1:0] mask;

    wire [N-1:0] req_masked = req & mask;
    wire [N-1:0] grant_masked = req_masked & (~req_masked + 1'b1);
    wire [N-1:0] grant_plain = req & (~req + 1'b1);

    assign any   = |req;
    assign grant = (|req_masked) ? grant_masked : grant_plain;

    // Requesters above the winner go first next time
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            mask <= {N{1'b1}};
        end else if (advance && any) begin
            mask <= ~((grant << 1) - 1'b1) & ~grant;
        end
    end

endmodule
