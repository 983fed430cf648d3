// Equivalence miter for emp_rdq with the AXI read response rule
module axi_miter (
    input wire clk
);

    localparam ID_W    = 6;
    localparam IDS     = 64;
    localparam COUNT_W = 9;

    // Reset in the first cycle, free afterwards
    reg  first = 1'b1;
    wire rst_free;

    always @(posedge clk) begin
        first <= 1'b0;
    end

    // Free AXI inputs, shared by both copies
    wire            arready;
    wire [ID_W-1:0] rid;
    wire            rlast;
    wire            rvalid;
    wire            arvalid;
    wire [ID_W-1:0] arid;
    wire            rready;

    equiv u_equiv (
        .clk        (clk),
        .rst_n      (first ? 1'b0 : rst_free),
        .axi_arid   (arid),
        .axi_arvalid(arvalid),
        .axi_arready(arready),
        .axi_rid    (rid),
        .axi_rlast  (rlast),
        .axi_rvalid (rvalid),
        .axi_rready (rready)
    );

    // Bursts outstanding per ID, counted at the ports
    reg [COUNT_W-1:0] outstanding [0:IDS-1];
    integer i;

    always @(posedge clk) begin
        if (first || !rst_free) begin
            for (i = 0; i < IDS; i = i + 1) begin
                outstanding[i] <= {COUNT_W{1'b0}};
            end
        end else begin
            for (i = 0; i < IDS; i = i + 1) begin
                outstanding[i] <= outstanding[i]
                                  + (arvalid && arready && (arid == i))
                                  - (rvalid && rready && rlast && (rid == i));
            end
        end
    end

    // AXI4 lets a slave return read data only for a burst it has accepted
    // and not yet finished, so an R beat never names an ID with nothing
    // outstanding.
    always @(*) begin
        if (!first && rst_free && rvalid) begin
            assume (outstanding[rid] != {COUNT_W{1'b0}});
        end
    end

endmodule
