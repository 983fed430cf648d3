// Stress and throughput tests, included in the environment class

    // Util workload

    localparam logic [47:0] UTIL_TABLE = 48'h0040_0000_0000;
    localparam int unsigned UTIL_ROWS = 1 << 20;

    task util_setup(input int d);
      mem.set_backpressure(1'b0);
      mem.set_latency(150, 250);
      mem.set_pattern(1'b1, UTIL_TABLE, 49'(UTIL_ROWS) * 256);
      setup_domain(d);
      setup_slot(d, 0, UTIL_ROWS, 256, 128, FMT_BF16, 1'b0, 1'b0, UTIL_TABLE);
    endtask

    // BF16 sum job of bags of 32 uniform random rows; the model gets the lines it reads
    task util_job(input int q, input int unsigned num_bags, output desc_t desc);
      int unsigned lens[$];
      longint rows[$];
      for (int unsigned b = 0; b < num_bags; b++) begin
        lens.push_back(32);
        for (int i = 0; i < 32; i++) rows.push_back(urand(UTIL_ROWS));
      end
      foreach (rows[i]) model_take_pattern(row_addr(q_domain[q], 0, rows[i]), 256);
      build_job(q, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
    endtask

    // R beats per cycle between 10% and 90% of the expected beats from now
    task measure_utilization(input longint unsigned expected_beats, output real utilization);
      longint unsigned start;
      longint unsigned beats0;
      longint unsigned cycle0;
      start = mem.r_beats;
      while (mem.r_beats - start < expected_beats / 10) @(posedge vif.clk);
      beats0 = mem.r_beats;
      cycle0 = vif.cycle;
      while (mem.r_beats - start < expected_beats * 9 / 10) @(posedge vif.clk);
      utilization = 100.0 * real'(mem.r_beats - beats0) / real'(vif.cycle - cycle0);
    endtask

    // The util workload from one queue, with long jobs and with short ones
    task test_util_one_queue();
      desc_t desc;
      int unsigned bags_per_job [2] = '{64, 4};
      int unsigned jobs [2] = '{12, 192};
      real utilization [2];
      util_setup(0);
      setup_queue(0, 0, 8);

      for (int phase = 0; phase < 2; phase++) begin
        for (int unsigned j = 0; j < jobs[phase]; j++) begin
          util_job(0, bags_per_job[phase], desc);
          post_job(desc, 1'b0);
        end
        ring_doorbell(0);
        measure_utilization(64'(jobs[phase] * bags_per_job[phase]) * 32 * 4, utilization[phase]);
        $display("read-bus utilization from one queue, jobs of %0d bags: %.1f%%", bags_per_job[phase],
                 utilization[phase]);
        wait_idle();
      end
      check_all();
      for (int phase = 0; phase < 2; phase++)
        if (utilization[phase] < 90.0)
          $fatal(1, "tb: read-bus utilization %.1f%% with jobs of %0d bags is below 90%%", utilization[phase],
                 bags_per_job[phase]);
    endtask
