// Reset synchronizer: asserts asynchronously, releases on the second clock edge.
module emp_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

    reg [1:0] sync;

    always @(posedge clk or negedge rst_in_n) begin
        if (!rst_in_n) begin
            sync <= 2'b00;
        end else begin
            sync <= {sync[0], 1'b1};
        end
    end

    assign rst_out_n = sync[1];

endmodule
