// Bound checker of emp_abort: stop and done sequencing per queue.
module emp_abort_chk (
    clk,
    rst_n,
    regs_q_abort,
    dfetch_q_busy,
    abort_q_stop,
    abort_q_done
);

`include "emp_defs.vh"

    input logic                  clk;
    input logic                  rst_n;
    input logic [NUM_QUEUES-1:0] regs_q_abort;
    input logic [NUM_QUEUES-1:0] dfetch_q_busy;
    input logic [NUM_QUEUES-1:0] abort_q_stop;
    input logic [NUM_QUEUES-1:0] abort_q_done;

    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            a_stop_follows_abort: assert property (@(posedge clk) disable iff (!rst_n)
                regs_q_abort[q] |=> abort_q_stop[q]);

            a_stop_needs_abort: assert property (@(posedge clk) disable iff (!rst_n)
                !abort_q_stop[q] ##1 abort_q_stop[q] |-> $past(regs_q_abort[q]));

            a_stop_falls_with_done: assert property (@(posedge clk) disable iff (!rst_n)
                abort_q_stop[q] ##1 !abort_q_stop[q] |-> abort_q_done[q]);

            a_done_after_idle: assert property (@(posedge clk) disable iff (!rst_n)
                abort_q_done[q] |-> $past(abort_q_stop[q]) && !$past(dfetch_q_busy[q]));

            a_done_pulse: assert property (@(posedge clk) disable iff (!rst_n)
                abort_q_done[q] |=> !abort_q_done[q]);

            a_done_ends_stop: assert property (@(posedge clk) disable iff (!rst_n)
                abort_q_done[q] && abort_q_stop[q] |-> $past(regs_q_abort[q]));

            // Cycles stopped and idle without a done
            logic [2:0] idle_wait;

            always_ff @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    idle_wait <= 3'd0;
                end else if (abort_q_done[q] || !abort_q_stop[q] || dfetch_q_busy[q]) begin
                    idle_wait <= 3'd0;
                end else if (idle_wait != 3'd7) begin
                    idle_wait <= idle_wait + 3'd1;
                end
            end

            a_idle_bound: assert property (@(posedge clk) disable iff (!rst_n)
                abort_q_stop[q] && !dfetch_q_busy[q] && !abort_q_done[q] && idle_wait == 3'd2 |=> abort_q_done[q]);
        end
    endgenerate

endmodule

bind emp_abort emp_abort_chk u_emp_abort_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_q_abort  (regs_q_abort),
    .dfetch_q_busy (dfetch_q_busy),
    .abort_q_stop  (abort_q_stop),
    .abort_q_done  (abort_q_done)
);
