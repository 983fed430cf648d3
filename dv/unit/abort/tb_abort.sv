// Unit testbench of emp_abort against a busy model of each queue.
module tb_abort;

`include "emp_defs.vh"

    localparam int WATCHDOG_CYCLES = 200_000;
    localparam int DONE_BOUND      = 4;

    logic                  clk;
    logic                  rst_n;
    logic [NUM_QUEUES-1:0] regs_q_abort;
    logic [NUM_QUEUES-1:0] dfetch_q_busy;
    logic [NUM_QUEUES-1:0] abort_q_stop;
    logic [NUM_QUEUES-1:0] abort_q_done;

    initial begin
        clk = 1'b0;
        forever #5 clk = ~clk;
    end

    emp_abort dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .regs_q_abort  (regs_q_abort),
        .dfetch_q_busy (dfetch_q_busy),
        .abort_q_stop  (abort_q_stop),
        .abort_q_done  (abort_q_done)
    );

    // Per queue model: busy drains a number of cycles after the stop rises,
    // and may still rise in the cycle the stop appears (a read already on its
    // way when the abort was written).
    typedef enum int {IDLE, STOPPING} state_t;

    state_t state [0:NUM_QUEUES-1];
    int     drain_left [0:NUM_QUEUES-1];
    int     late_rise [0:NUM_QUEUES-1];
    int     idle_run [0:NUM_QUEUES-1];
    int     stop_age [0:NUM_QUEUES-1];
    int     episodes [0:NUM_QUEUES-1];
    int     dones [0:NUM_QUEUES-1];
    bit     prev_busy [0:NUM_QUEUES-1];
    bit     prev_stop [0:NUM_QUEUES-1];
    bit     prev_abort [0:NUM_QUEUES-1];
    bit     prev_drained [0:NUM_QUEUES-1];

    int     abort_pct;
    int     drain_max;
    int     late_pct;
    int     repeat_pct;
    bit     traffic_on;
    bit     first_cycle_abort;
    longint unsigned cycle;

    task automatic clear_model();
        for (int q = 0; q < NUM_QUEUES; q++) begin
            state[q] = IDLE;
            drain_left[q] = 0;
            late_rise[q] = 0;
            idle_run[q] = 0;
            stop_age[q] = 0;
            episodes[q] = 0;
            dones[q] = 0;
            prev_busy[q] = 0;
            prev_stop[q] = 0;
            prev_abort[q] = 0;
            prev_drained[q] = 1;
        end
    endtask

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            regs_q_abort  <= first_cycle_abort ? '1 : '0;
            dfetch_q_busy <= '0;
        end else begin
            cycle++;
            for (int q = 0; q < NUM_QUEUES; q++) begin
                // Stop follows an abort by one cycle and rises only then
                if (prev_abort[q] && !abort_q_stop[q]) begin
                    $fatal(1, "queue %0d: no stop the cycle after the abort", q);
                end
                if (abort_q_stop[q] && !prev_stop[q]) begin
                    if (!prev_abort[q]) $fatal(1, "queue %0d: stop rose without an abort", q);
                    start_episode(q);
                end

                // Done falls with the stop, once, after the queue was idle
                if (abort_q_done[q]) begin
                    if (!prev_stop[q]) $fatal(1, "queue %0d: done without a stop", q);
                    if (prev_busy[q]) $fatal(1, "queue %0d: done while busy", q);
                    if (!prev_drained[q]) $fatal(1, "queue %0d: done before the queue drained", q);
                    if (state[q] != STOPPING) $fatal(1, "queue %0d: done twice", q);
                    if (abort_q_stop[q] && !prev_abort[q]) $fatal(1, "queue %0d: stop held past done", q);
                    dones[q]++;
                    state[q] = IDLE;
                    if (abort_q_stop[q]) start_episode(q);
                end else if (prev_stop[q] && !abort_q_stop[q]) begin
                    $fatal(1, "queue %0d: stop fell without done", q);
                end
                if (state[q] == STOPPING && idle_run[q] > DONE_BOUND && stop_age[q] > DONE_BOUND) begin
                    $fatal(1, "queue %0d: idle for %0d cycles and no done", q, idle_run[q]);
                end

                prev_stop[q] = abort_q_stop[q];
                prev_busy[q] = dfetch_q_busy[q];
                prev_abort[q] = regs_q_abort[q];
                prev_drained[q] = !dfetch_q_busy[q] && late_rise[q] == 0 && drain_left[q] == 0;
                stop_age[q] = abort_q_stop[q] ? stop_age[q] + 1 : 0;
                idle_run[q] = (abort_q_stop[q] && !dfetch_q_busy[q]) ? idle_run[q] + 1 : 0;
            end

            // Busy model
            for (int q = 0; q < NUM_QUEUES; q++) begin
                bit busy_next;
                busy_next = dfetch_q_busy[q];
                if (state[q] == STOPPING) begin
                    if (late_rise[q] > 0) begin
                        late_rise[q]--;
                        busy_next = 1'b1;
                    end else if (drain_left[q] > 0) begin
                        drain_left[q]--;
                    end else begin
                        busy_next = 1'b0;
                    end
                end else if (traffic_on && !regs_q_abort[q] && !prev_abort[q]) begin
                    if ($urandom_range(0, 9) == 0) busy_next = !busy_next;
                end
                dfetch_q_busy[q] <= busy_next;
            end

            // Abort pulses, the first one straight out of reset
            for (int q = 0; q < NUM_QUEUES; q++) begin
                bit pulse;
                pulse = 1'b0;
                if (traffic_on) begin
                    if (state[q] == IDLE && !regs_q_abort[q]) begin
                        pulse = ($urandom_range(0, 99) < abort_pct);
                    end else if (state[q] == STOPPING) begin
                        pulse = ($urandom_range(0, 99) < repeat_pct);
                    end
                end
                regs_q_abort[q] <= pulse && !first_cycle_abort;
            end
            first_cycle_abort = 1'b0;

            if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
        end
    end

    // A queue that was idle when the stop rose may still turn busy for a
    // cycle, as a descriptor read issued in the abort cycle would.
    task automatic start_episode(int q);
        state[q] = STOPPING;
        episodes[q]++;
        idle_run[q] = 0;
        stop_age[q] = 0;
        drain_left[q] = $urandom_range(0, drain_max);
        late_rise[q] = (!dfetch_q_busy[q] && $urandom_range(0, 99) < late_pct) ? 1 : 0;
        if (!dfetch_q_busy[q] && late_rise[q] == 0) drain_left[q] = 0;
    endtask

    // Outputs stay low in reset
    int reset_age;

    always @(posedge clk) begin
        reset_age <= rst_n ? 0 : reset_age + 1;
    end

    always @(negedge clk) begin
        if (!rst_n && reset_age > 0 && (abort_q_stop != '0 || abort_q_done != '0)) begin
            $fatal(1, "stop or done high in reset");
        end
    end

    task automatic run(int cycles);
        traffic_on = 1'b1;
        repeat (cycles) @(posedge clk);
        traffic_on = 1'b0;
        repeat (drain_max + 20) @(posedge clk);
        for (int q = 0; q < NUM_QUEUES; q++) begin
            if (state[q] != IDLE || episodes[q] != dones[q]) begin
                $fatal(1, "queue %0d: %0d aborts, %0d done", q, episodes[q], dones[q]);
            end
        end
    endtask

    initial begin
        int seed;
        int total;
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        void'($urandom(seed));
        cycle = 0;
        traffic_on = 1'b0;
        first_cycle_abort = 1'b0;
        rst_n = 1'b0;
        clear_model();
        repeat (3) @(negedge clk);
        rst_n = 1'b1;

        // Busy already low, no late rise
        abort_pct = 5;
        drain_max = 0;
        late_pct = 0;
        repeat_pct = 0;
        run(2000);

        // Busy falls some cycles after the stop, or rises just after it
        drain_max = 30;
        late_pct = 50;
        run(5000);

        // Repeated abort writes while stopping
        repeat_pct = 20;
        run(5000);

        // Reset while queues are stopping, then an abort in the first cycle
        abort_pct = 30;
        traffic_on = 1'b1;
        repeat (200) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        traffic_on = 1'b0;
        clear_model();
        first_cycle_abort = 1'b1;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        abort_pct = 5;
        run(5000);

        total = 0;
        for (int q = 0; q < NUM_QUEUES; q++) total += dones[q];
        if (total == 0) $fatal(1, "no abort completed after reset");
        $display("%0d aborts completed after reset", total);
        $display("TEST PASSED");
        $finish;
    end

endmodule
