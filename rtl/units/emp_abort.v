// Abort sequencer. An abort pulse raises the queue's stop, which we hold until
// the queue has been seen idle, then drop it and pulse done.
module emp_abort #(
    parameter NUM_QUEUES = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [NUM_QUEUES-1:0] regs_q_abort,
    input  wire [NUM_QUEUES-1:0] dfetch_q_busy,
    output reg  [NUM_QUEUES-1:0] abort_q_stop,
    output reg  [NUM_QUEUES-1:0] abort_q_done
);

    localparam SETTLE_W = 2;
    localparam [SETTLE_W-1:0] SETTLE_CYCLES = 2;

    // BUSY is registered in emp_dfetch and lags the stop, so a descriptor read
    // started in the cycle of the abort only shows a cycle later. We therefore
    // look at BUSY only once the stop has been up for SETTLE_CYCLES.
    wire [NUM_QUEUES-1:0] abort_idle;

    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            reg [SETTLE_W-1:0] settle;

            assign abort_idle[q] = abort_q_stop[q] && !dfetch_q_busy[q] && (settle == SETTLE_CYCLES);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    settle <= {SETTLE_W{1'b0}};
                end else if (!abort_q_stop[q] || abort_idle[q]) begin
                    settle <= {SETTLE_W{1'b0}};
                end else if (settle != SETTLE_CYCLES) begin
                    settle <= settle + 1'b1;
                end
            end
        end
    endgenerate

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            abort_q_stop <= {NUM_QUEUES{1'b0}};
            abort_q_done <= {NUM_QUEUES{1'b0}};
        end else begin
            abort_q_stop <= regs_q_abort | (abort_q_stop & ~abort_idle);
            abort_q_done <= abort_idle;
        end
    end

endmodule
