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

    // Completions of a set of queues, summed
    task count_completions(input int queues[$], output longint unsigned total);
      logic [31:0] value;
      total = 0;
      foreach (queues[i]) begin
        read_reg(qreg(queues[i], QREG_CPL_COUNT), value);
        total += value;
      end
    endtask

    // True while one of the queues has a posted descriptor that has not become a job
    task any_backlog(input int queues[$], output bit waiting);
      logic [31:0] head;
      waiting = 1'b0;
      foreach (queues[i]) begin
        read_reg(qreg(queues[i], QREG_HEAD), head);
        if (head != q_tail[queues[i]]) waiting = 1'b1;
      end
    endtask

    // A victim keeps reading and completing while an aggressor in another domain writes many short
    // bags whose write responses take 2,000 cycles. Equal weights give the victim at least half the
    // read bus even against a saturating aggressor, and it must finish a job in every slice.
    // Without victim_reserves every quota register keeps its reset value.
    task test_wr_slow(input bit victim_reserves = 1'b1);
      localparam int SLICES = 10;
      localparam int SLICE_CYCLES = 5000;
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int victim[$];
      int aggressor[$];
      longint unsigned done0;
      longint unsigned done1;
      longint unsigned beats0;
      longint unsigned cycle0;
      real share;
      bit waiting;
      int idle_slices;
      int first_idle;
      string victim_quota;
      string aggressor_quota;
      util_setup(0);
      setup_domain(1);
      setup_slot(1, 0, 256, 256, 128, FMT_BF16);
      setup_slot(1, 1, 256, 128, 32, FMT_FP32);
      if (victim_reserves) begin
        apb_write(dreg(0, DREG_TAG_RSV), 32'd64);
        apb_write(dreg(0, DREG_LINE_RSV), 32'd256);
      end
      quota_text(0, victim_quota);
      quota_text(1, aggressor_quota);
      mem.add_write_latency_region(WIN0_BASE + WIN0_SIZE, 49'(WIN0_SIZE), 2000, 2000);
      victim = '{0, 1};
      aggressor = '{2, 3};
      setup_queue(0, 0, 6);
      setup_queue(1, 0, 6);
      setup_queue(2, 1, 5);
      setup_queue(3, 1, 5);

      for (int j = 0; j < 16; j++) begin
        foreach (victim[i]) begin
          util_job(victim[i], 16, desc);
          post_job(desc, 1'b0);
        end
      end
      for (int j = 0; j < 10; j++) begin
        foreach (aggressor[i]) begin
          lens.delete();
          rows.delete();
          for (int b = 0; b < 64; b++) begin
            lens.push_back(urange(1, 3));
            for (int unsigned k = 0; k < lens[b]; k++) rows.push_back(urand(256));
          end
          build_job(aggressor[i], j % 2, urand(4), 1'b0, 1'b0, urand(2), lens, rows, desc);
          post_job(desc, 1'b0);
        end
      end
      for (int q = 0; q < 4; q++) ring_doorbell(q);

      // Victim read rate and completions per slice, after the aggressor's first responses are due.
      // A slice without a job fails the test only after the model has checked every output.
      wait_cycles(10000);
      beats0 = mem.r_beats_dom[0];
      cycle0 = vif.cycle;
      count_completions(victim, done0);
      idle_slices = 0;
      first_idle = -1;
      for (int s = 0; s < SLICES; s++) begin
        wait_cycles(SLICE_CYCLES);
        count_completions(victim, done1);
        if (done1 == done0) begin
          $display("tb: victim finished no job in cycles %0d to %0d (%0d jobs done, %0d read beats)",
                   vif.cycle - SLICE_CYCLES, vif.cycle, done1, mem.r_beats_dom[0]);
          if (first_idle < 0) first_idle = s;
          idle_slices++;
        end
        done0 = done1;
      end
      share = 100.0 * real'(mem.r_beats_dom[0] - beats0) / real'(vif.cycle - cycle0);
      any_backlog(aggressor, waiting);
      if (!waiting) $fatal(1, "tb: the aggressor ran out of posted jobs inside the window");
      $display("%s: victim %s, aggressor %s: victim read beats on %.1f%% of %0d cycles, a job in %0d of %0d slices of %0d cycles, aggressor writes in flight %0d %0d",
               test_name, victim_quota, aggressor_quota, share, vif.cycle - cycle0, SLICES - idle_slices, SLICES,
               SLICE_CYCLES, mem.wr_out_q[2], mem.wr_out_q[3]);
      check_all();
      if (share < 50.0) $fatal(1, "tb: victim read on %.1f%% of cycles, below 50%%", share);
      if (idle_slices != 0)
        $fatal(1, "tb: victim finished no job in %0d of %0d slices, the first from cycle %0d of the window",
               idle_slices, SLICES, first_idle * SLICE_CYCLES);
    endtask

    // A domain held at its tag maximum by slow reads, with queues waiting for descriptor and array
    // reads, must not hold back the descriptor and array reads of other domains. The others get
    // 4,000 cycles, the shortest latency of domain 0, so a read of theirs that waited for one of
    // domain 0's tags to come back makes the test fail.
    task test_ctl_blocked();
      localparam int OTHER_TIMEOUT = 4000;
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int blocked[$];
      int others[$];
      int waits;
      longint unsigned posted_at;
      longint unsigned done;
      bit waiting;
      setup_domain(0);
      setup_slot(0, 0, 4096, 64, 32, FMT_BF16);
      apb_write(dreg(0, DREG_TAG_MAX), 32'd33);
      for (int d = 1; d < 4; d++) begin
        setup_domain(d);
        setup_slot(d, 0, 200, 128, 32, FMT_FP32);
        setup_slot(d, 1, 200, 72, 56, FMT_INT8);
      end
      mem.add_latency_region(table_base(0, 0), 49'(TABLE_SLOT_SPAN), 4000, 5000);
      mem.add_latency_region(WIN0_BASE, 49'(WIN0_SIZE), 4000, 5000);
      for (int q = 0; q < 12; q++) begin
        setup_queue(q, 0, 4);
        blocked.push_back(q);
      end
      for (int q = 12; q < 16; q++) begin
        setup_queue(q, 1 + (q - 12) / 2, 4);
        others.push_back(q);
      end

      // Every read of domain 0 takes 4,000 cycles or more, so after the first round trip its
      // queues wait for arrays and descriptors with all 33 tags in flight. Most indices are out of
      // bounds and read nothing, so the tags go mostly to descriptor and array reads.
      for (int j = 0; j < 6; j++) begin
        foreach (blocked[i]) begin
          lens.delete();
          rows.delete();
          for (int b = 0; b < 4; b++) begin
            lens.push_back(32);
            for (int k = 0; k < 32; k++) rows.push_back(urand(4) == 0 ? urand(4096) : 4096 + urand(100));
          end
          build_job(blocked[i], 0, urand(4), 1'b1, urand(2), urand(2), lens, rows, desc);
          post_job(desc, 1'b0);
        end
      end
      foreach (blocked[i]) ring_doorbell(blocked[i]);
      wait_cycles(10000);
      for (waits = 0; mem.rd_out_dom[0] < 33; waits++) begin
        if (waits > 50000)
          $fatal(1, "tb: domain 0 never reached its tag maximum, %0d reads in flight", mem.rd_out_dom[0]);
        @(posedge vif.clk);
      end

      // The other domains' jobs finish while domain 0 stays at its maximum
      posted_at = vif.cycle;
      foreach (others[i]) begin
        for (int j = 0; j < 3; j++) begin
          random_job(others[i], urand(2), desc, 4, 6);
          post_job(desc);
        end
      end
      waits = 0;
      forever begin
        count_completions(others, done);
        if (done == 64'(3 * others.size())) break;
        wait_cycles(100);
        waits += 100;
        if (waits > OTHER_TIMEOUT)
          $fatal(1, "tb: other domains finished %0d of %0d jobs in %0d cycles while domain 0 was at its maximum",
                 done, 3 * others.size(), waits);
      end
      any_backlog(blocked, waiting);
      $display("ctl_blocked: other domains finished %0d jobs in %0d cycles, domain 0 reads in flight %0d, %s",
               done, vif.cycle - posted_at, mem.rd_out_dom[0],
               waiting ? "descriptors still waiting" : "no descriptor waiting");
      if (mem.rd_out_dom[0] < 33 || !waiting)
        $fatal(1, "tb: domain 0 left its tag maximum before the other domains were done");

      // Fast reads again, so domain 0 drains
      mem.clear_latency_regions();
      check_all();
    endtask

    // Mean bags of one to three rows back to back
    task test_mean_short();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int unsigned total_bags;
      longint unsigned cycle0;
      real rate;
      mem.set_backpressure(1'b0);
      for (int d = 0; d < 2; d++) begin
        setup_domain(d);
        setup_slot(d, 0, 512, 256, 128, FMT_BF16);
        setup_slot(d, 1, 512, 512, 128, FMT_FP32);
        setup_slot(d, 2, 512, 136, 128, FMT_INT8);
        setup_slot(d, 3, 512, 256, 128, FMT_FP16);
        setup_queue(2 * d, d, 5);
        setup_queue(2 * d + 1, d, 5);
      end
      total_bags = 0;
      for (int j = 0; j < 16; j++) begin
        for (int q = 0; q < 4; q++) begin
          lens.delete();
          rows.delete();
          for (int b = 0; b < 64; b++) begin
            lens.push_back(urange(1, 3));
            for (int unsigned k = 0; k < lens[b]; k++) rows.push_back(urand(512));
          end
          build_job(q, j % 4, MODE_MEAN, urand(2), urand(2), urand(2), lens, rows, desc);
          post_job(desc, 1'b0);
          total_bags += 64;
        end
      end
      cycle0 = vif.cycle;
      for (int q = 0; q < 4; q++) ring_doorbell(q);
      wait_idle();
      rate = 1000.0 * real'(total_bags) / real'(vif.cycle - cycle0);
      check_all();
      $display("mean_short: %0d mean bags of 1 to 3 rows, dimension 128, in %0d cycles, %.1f bags per 1,000 cycles",
               total_bags, vif.cycle - cycle0, rate);
    endtask

    // CACHE_INVAL takes a privileged write of any value while every domain runs jobs on cacheable
    // slots, and refuses an unprivileged one
    task test_inval_active();
      desc_t desc;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        setup_domain(d);
        setup_slot(d, 0, 64, 256, 64, FMT_BF16, 1'b1, 1'b0, '0, 1'b1);
        setup_queue(2 * d, d, 4);
      end
      for (int j = 0; j < 4; j++) begin
        for (int q = 0; q < NUM_QUEUES; q += 2) begin
          random_job(q, 0, desc, 6, 12);
          post_job(desc);
        end
      end
      wait_cycles(300);

      // Every slot, single bytes, random values and zero
      apb_write(REG_CACHE_INVAL, 32'hFFFF_FFFF);
      cache_expect_pending(32'h1111_1111, "a CACHE_INVAL write of every slot");
      apb_write(REG_CACHE_INVAL, 32'hFFFF_FFFF, USER);
      for (int b = 0; b < 4; b++) apb_write(REG_CACHE_INVAL, 32'hFFFF_FFFF, PRIV, 4'(1 << b));
      for (int i = 0; i < 8; i++) apb_write(REG_CACHE_INVAL, $urandom);
      apb_write(REG_CACHE_INVAL, 32'd0);
      cache_inval_wait(32'hFFFF_FFFF);

      for (int q = 0; q < NUM_QUEUES; q += 2) begin
        random_job(q, 0, desc, 6, 12);
        post_job(desc);
      end
      check_all();
    endtask

    // Quota write whose outcome the test states on its own, besides the model's check in apb_write
    task quota_write(input int d, input int ofs, input int unsigned value, input bit refused);
      logic [31:0] rdata;
      logic err;
      int expected;
      expected = emp_model_apb_write(32'(dreg(d, ofs)), value, 32'hF, 32'(PRIV));
      apb_xfer(1'b1, dreg(d, ofs), value, 4'hF, PRIV, rdata, err);
      if (err !== refused || expected != int'(refused))
        $fatal(1, "tb: domain %0d register %h = %0d gave PSLVERR %0d, model %0d, expected %0d", d, ofs, value, err,
               expected, refused);
      if (!err) shadow[32'(dreg(d, ofs))] = value;
      compare_reg(dreg(d, ofs), $sformatf("domain %0d register %h", d, ofs));
    endtask

    // Reservations may not eat into the last largest request of the shared pool, and a domain
    // without a reservation still runs 33-line rows when the others have reserved everything
    task test_rsv_limit();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      for (int d = 0; d < NUM_DOMAINS; d++) setup_domain(d);

      // Maximums and reservations of one domain
      quota_write(0, DREG_TAG_MAX, 32, 1'b1);
      quota_write(0, DREG_TAG_MAX, 257, 1'b1);
      quota_write(0, DREG_TAG_MAX, 33, 1'b0);
      quota_write(0, DREG_TAG_RSV, 34, 1'b1);
      quota_write(0, DREG_TAG_RSV, 33, 1'b0);
      quota_write(0, DREG_TAG_MAX, 32, 1'b1);
      quota_write(0, DREG_TAG_RSV, 0, 1'b0);
      quota_write(0, DREG_TAG_MAX, 256, 1'b0);
      quota_write(0, DREG_LINE_MAX, 32, 1'b1);
      quota_write(0, DREG_LINE_MAX, 513, 1'b1);
      quota_write(0, DREG_LINE_MAX, 40, 1'b0);
      quota_write(0, DREG_LINE_RSV, 41, 1'b1);
      quota_write(0, DREG_LINE_MAX, 512, 1'b0);

      // Tag reservations up to 256 - 33 = 223 in all
      for (int d = 0; d < 6; d++) quota_write(d, DREG_TAG_RSV, 32, 1'b0);
      quota_write(6, DREG_TAG_RSV, 32, 1'b1);
      quota_write(6, DREG_TAG_RSV, 31, 1'b0);
      quota_write(7, DREG_TAG_RSV, 1, 1'b1);
      quota_write(5, DREG_TAG_RSV, 33, 1'b1);
      quota_write(5, DREG_TAG_RSV, 31, 1'b0);
      quota_write(7, DREG_TAG_RSV, 1, 1'b0);

      // Line reservations up to 512 - 33 = 479 in all
      for (int d = 0; d < 7; d++) quota_write(d, DREG_LINE_RSV, 68, 1'b0);
      quota_write(7, DREG_LINE_RSV, 4, 1'b1);
      quota_write(7, DREG_LINE_RSV, 3, 1'b0);
      quota_write(0, DREG_LINE_RSV, 69, 1'b1);

      // Domain 7 reserves one tag and three lines, less than one of its rows, while domain 0
      // saturates the bus with its reservation and the rest of the pool
      setup_slot(0, 0, 512, 256, 128, FMT_BF16);
      setup_slot(7, 0, 96, 2052, 512, FMT_FP32);
      setup_queue(0, 0, 5);
      setup_queue(1, 0, 5);
      setup_queue(15, 7, 4);
      for (int j = 0; j < 12; j++) begin
        for (int q = 0; q < 2; q++) begin
          random_job(q, 0, desc, 16, 32);
          post_job(desc, 1'b0);
        end
      end
      ring_doorbell(0);
      ring_doorbell(1);
      wait_cycles(2000);
      for (int j = 0; j < 6; j++) begin
        lens = '{8, 8};
        rows.delete();
        for (int i = 0; i < 16; i++) rows.push_back(urand(96));
        build_job(15, 0, j % 4, 1'b0, 1'b0, j % 2, lens, rows, desc);
        post_job(desc);
      end
      check_all();
    endtask
