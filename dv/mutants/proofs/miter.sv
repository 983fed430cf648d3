// Equivalence miter around the module built by equiv_make
module miter (
    input wire clk
);

    // Reset in the first cycle, free afterwards
    reg  first = 1'b1;
    wire rst_free;

    always @(posedge clk) begin
        first <= 1'b0;
    end

    // Inputs left open here are made free and shared by both copies
    equiv u_equiv (
        .clk  (clk),
        .rst_n(first ? 1'b0 : rst_free)
    );

endmodule
