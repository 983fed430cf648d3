// Update row room of the writer. Per queue we count two bursts for every row
// that emp_rob has announced and the packer has not finished, and one for every
// row burst still waiting for its B response. We also free each row's update
// table entry at the B response of its last burst.
module emp_wr_uroom #(
    parameter ROW_ENTRIES = 56
) (
    clk,
    rst_n,
    rob_urow_valid,
    rob_urow_queue,
    push_whole,
    push_queue,
    rsp_row,
    rsp_row_end,
    rsp_queue,
    rsp_ent,
    wr_q_uroom,
    wr_ent_free_valid,
    wr_ent_free_idx
);

    `include "emp_defs.vh"

    localparam LOAD_W = 7;
    localparam [LOAD_W-1:0] ROW_CHARGE = UPD_ROOM_BURSTS;
    localparam [LOAD_W-1:0] ROOM_LOAD = ROW_ENTRIES - 2 * UPD_ROOM_BURSTS;

    input wire clk;
    input wire rst_n;

    // Rows released by emp_rob
    input wire rob_urow_valid;
    input wire [QUEUE_W-1:0] rob_urow_queue;

    // Row written in a single burst, which gives back the unused one
    input wire push_whole;
    input wire [QUEUE_W-1:0] push_queue;

    // Row burst answered
    input wire rsp_row;
    input wire rsp_row_end;
    input wire [QUEUE_W-1:0] rsp_queue;
    input wire [ENT_W-1:0] rsp_ent;

    output reg [NUM_QUEUES-1:0] wr_q_uroom;
    output reg wr_ent_free_valid;
    output reg [ENT_W-1:0] wr_ent_free_idx;

    reg [LOAD_W-1:0] queue_load[0:NUM_QUEUES-1];

    // The bit is registered from the next load, so in cycle t it counts every
    // pulse up to t - 1. A pick at t and its pulse at t + 1 leave at most two
    // rows unseen, which the room of two rows covers.
    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            wire [QUEUE_W-1:0] queue_id  = q;
            wire               charge    = rob_urow_valid && (rob_urow_queue == queue_id);
            wire               refund    = push_whole && (push_queue == queue_id);
            wire               answered  = rsp_row && (rsp_queue == queue_id);
            wire [LOAD_W-1:0]  load_down = {{(LOAD_W - 1) {1'b0}}, refund} + {{(LOAD_W - 1) {1'b0}}, answered};
            wire [LOAD_W-1:0]  load_next = queue_load[q] + (charge ? ROW_CHARGE : {LOAD_W{1'b0}}) - load_down;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    queue_load[q] <= {LOAD_W{1'b0}};
                    wr_q_uroom[q] <= 1'b0;
                end else begin
                    queue_load[q] <= load_next;
                    wr_q_uroom[q] <= (load_next <= ROOM_LOAD);
                end
            end
        end
    endgenerate

    // Entry free
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_ent_free_valid <= 1'b0;
            wr_ent_free_idx   <= {ENT_W{1'b0}};
        end else begin
            wr_ent_free_valid <= rsp_row && rsp_row_end;
            if (rsp_row && rsp_row_end) begin
                wr_ent_free_idx <= rsp_ent;
            end
        end
    end

endmodule
