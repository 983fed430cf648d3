// Reset synchronizer: asserts asynchronously, releases on the second clock edge.
module emp_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n,
    output wire rst_ready_n
);

    reg [1:0] sync;
    (* keep *)
    always @(posedge clk or negedge rst_in_n) begin
        if (!rst_in_n) begin
            sync <= 2'b00;
        end else begin
            sync <= {sync[0], 1'b1};
        end
    end

    assign rst_out_n = sync[1];

    // Copy of the last stage for the APB ready alone, so that PREADY does not
    // wait on the reset tree. keep on both blocks stops the two being merged.
    reg ready_sync;

    (* keep *)
    always @(posedge clk or negedge rst_in_n) begin
        if (!rst_in_n) begin
            ready_sync <= 1'b0;
        end else begin
            ready_sync <= sync[0];
        end
    end

    assign rst_ready_n = ready_sync;

endmodule
