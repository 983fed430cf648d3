// Joined emp_red with a reset in the first cycle, free afterwards, and every
// output known
module miter (
    input wire clk
);

    `include "emp_defs.vh"

    reg  first = 1'b1;
    wire rst_free;

    always @(posedge clk) begin
        first <= 1'b0;
    end

    // X masks of the outputs, inputs left open are free
    wire                   red_chunk_ready_x;
    wire                   red_out_valid_x;
    wire [FIN_W-1:0]       red_out_data_x;
    wire [FIN_GROUP_W-1:0] red_out_group_x;
    wire                   red_out_last_x;
    wire [RM_W-1:0]        red_out_meta_x;

    equiv u_equiv (
        .clk              (clk),
        .rst_n            (first ? 1'b0 : rst_free),
        .red_chunk_ready_x(red_chunk_ready_x),
        .red_out_valid_x  (red_out_valid_x),
        .red_out_data_x   (red_out_data_x),
        .red_out_group_x  (red_out_group_x),
        .red_out_last_x   (red_out_last_x),
        .red_out_meta_x   (red_out_meta_x)
    );

    always @* begin
        assert (!(|{red_chunk_ready_x, red_out_valid_x, red_out_data_x, red_out_group_x, red_out_last_x, red_out_meta_x}));
    end

endmodule
