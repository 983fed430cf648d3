// Formal properties of emp_abort, bound into the unit.
module emp_abort_fv (
    clk,
    rst_n,
    regs_q_abort,
    dfetch_q_busy,
    abort_q_stop,
    abort_q_done
);

`include "emp_defs.vh"

    localparam IDLE_BOUND = 3;

    input logic                  clk;
    input logic                  rst_n;
    input logic [NUM_QUEUES-1:0] regs_q_abort;
    input logic [NUM_QUEUES-1:0] dfetch_q_busy;
    input logic [NUM_QUEUES-1:0] abort_q_stop;
    input logic [NUM_QUEUES-1:0] abort_q_done;

    // Reset in the first cycle only
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;

    always_comb begin
        assume (init != rst_n);
    end

    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            logic [2:0] idle_wait;

            // Cycles the queue has been stopped and idle without a done
            always_ff @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    idle_wait <= 3'd0;
                end else if (abort_q_done[q] || !abort_q_stop[q] || dfetch_q_busy[q]) begin
                    idle_wait <= 3'd0;
                end else if (idle_wait != 3'd7) begin
                    idle_wait <= idle_wait + 3'd1;
                end
            end

            a_done_after_stop: assert property (@(posedge clk) disable iff (!rst_n)
                !abort_q_done[q] || ($past(abort_q_stop[q]) && !$past(dfetch_q_busy[q])));
            a_stop_ends_with_done: assert property (@(posedge clk) disable iff (!rst_n)
                !($past(abort_q_stop[q]) && !abort_q_stop[q]) || abort_q_done[q]);
            a_done_once: assert property (@(posedge clk) disable iff (!rst_n)
                !abort_q_done[q] || !$past(abort_q_done[q]));
            a_done_ends_stop: assert property (@(posedge clk) disable iff (!rst_n)
                !(abort_q_done[q] && abort_q_stop[q]) || $past(regs_q_abort[q]));
            a_idle_bound: assert property (@(posedge clk) disable iff (!rst_n)
                !$past(abort_q_stop[q] && !dfetch_q_busy[q] && !abort_q_done[q] && idle_wait == IDLE_BOUND - 1) ||
                abort_q_done[q]);
        end
    endgenerate

endmodule

bind emp_abort emp_abort_fv u_abort_fv (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_q_abort (regs_q_abort),
    .dfetch_q_busy(dfetch_q_busy),
    .abort_q_stop (abort_q_stop),
    .abort_q_done (abort_q_done)
);
