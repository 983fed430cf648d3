// Abort sequencer. An abort pulse raises the queue's stop, which we hold until
// the queue has been seen idle, then drop it and pulse done.
module emp_abort (
    clk,
    rst_n,
    regs_q_abort,
    dfetch_q_busy,
    abort_q_stop,
    abort_q_done
);

`include "emp_defs.vh"

    localparam SETTLE_CYCLES = 2;
    localparam SETTLE_W      = 2;

    input  wire                  clk;
    input  wire                  rst_n;
    input  wire [NUM_QUEUES-1:0] regs_q_abort;
    input  wire [NUM_QUEUES-1:0] dfetch_q_busy;
    output reg  [NUM_QUEUES-1:0] abort_q_stop;
    output reg  [NUM_QUEUES-1:0] abort_q_done;

    integer                      queue;
    integer                      idle_queue;

    // BUSY is registered in emp_dfetch and lags the stop, so a descriptor read
    // started in the cycle of the abort only shows a cycle later. We therefore
    // look at BUSY only once the stop has been up for SETTLE_CYCLES.
    reg  [SETTLE_W-1:0]          abort_settle [0:NUM_QUEUES-1];
    reg  [NUM_QUEUES-1:0]        abort_idle;

    always @(*) begin
        for (idle_queue = 0; idle_queue < NUM_QUEUES; idle_queue = idle_queue + 1) begin
            abort_idle[idle_queue] = abort_q_stop[idle_queue] && !dfetch_q_busy[idle_queue] &&
                                     (abort_settle[idle_queue] == SETTLE_CYCLES[SETTLE_W-1:0]);
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            abort_q_stop <= {NUM_QUEUES{1'b0}};
            abort_q_done <= {NUM_QUEUES{1'b0}};
            for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
                abort_settle[queue] <= {SETTLE_W{1'b0}};
            end
        end else begin
            abort_q_stop <= regs_q_abort | (abort_q_stop & ~abort_idle);
            abort_q_done <= abort_idle;
            for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
                if (!abort_q_stop[queue] || abort_idle[queue]) begin
                    abort_settle[queue] <= {SETTLE_W{1'b0}};
                end else if (abort_settle[queue] != SETTLE_CYCLES[SETTLE_W-1:0]) begin
                    abort_settle[queue] <= abort_settle[queue] + 1'b1;
                end
            end
        end
    end

endmodule
