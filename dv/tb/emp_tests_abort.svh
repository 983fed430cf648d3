// Abort swept across the descriptor fetch of a fresh job, included in the environment class

    // Doorbell and ABORT of one queue back to back on APB. The ABORT access completes offset
    // cycles after the doorbell access, or before it when offset is negative. The model sees
    // neither write.
    task doorbell_abort(input int q, input int offset);
      logic [15:0] addr [2];
      logic [31:0] data [2];
      logic [2:0] prot [2];
      longint unsigned done_at [2];
      int gap;
      int first;
      int waits;
      gap = offset < 0 ? -offset : offset;
      if (gap < 2) $fatal(1, "tb: two APB accesses are at least two cycles apart, offset %0d", offset);
      first = offset < 0 ? 1 : 0;
      addr[first] = qreg(q, QREG_TAIL);
      data[first] = q_tail[q];
      prot[first] = USER;
      addr[1-first] = qreg(q, QREG_CTRL);
      data[1-first] = 32'd1 << QCTRL_ABORT_BIT;
      prot[1-first] = PRIV;

      for (int i = 0; i < 2; i++) begin
        @(negedge vif.clk);
        if (i == 1 && gap > 2) begin
          vif.apb_psel = 1'b0;
          vif.apb_penable = 1'b0;
          repeat (gap - 2) @(negedge vif.clk);
        end
        vif.apb_psel = 1'b1;
        vif.apb_penable = 1'b0;
        vif.apb_pwrite = 1'b1;
        vif.apb_paddr = addr[i];
        vif.apb_pwdata = data[i];
        vif.apb_pstrb = 4'hF;
        vif.apb_pprot = prot[i];
        @(negedge vif.clk);
        vif.apb_penable = 1'b1;
        waits = 0;
        do begin
          @(posedge vif.clk);
          waits++;
          if (waits > 200) $fatal(1, "apb: no PREADY for access to %h", addr[i]);
        end while (vif.apb_pready !== 1'b1);
        if (vif.apb_pslverr !== 1'b0) $fatal(1, "apb: write %h = %h refused", addr[i], data[i]);
        done_at[i] = vif.cycle;
      end
      @(negedge vif.clk);
      vif.apb_psel = 1'b0;
      vif.apb_penable = 1'b0;

      // TAIL and CTRL take no wait state, so the spacing is exact
      if (done_at[1] - done_at[0] != longint'(gap))
        $fatal(1, "tb: doorbell and ABORT %0d cycles apart, %0d intended", done_at[1] - done_at[0], gap);
    endtask

    // Every read address range of the aborted queue's jobs, for in-flight counts
    function void watch_job_reads(input desc_t desc, ref int watches[$]);
      logic [47:0] lo;
      logic [47:0] hi;
      int unsigned isize;
      int unsigned osize;
      isize = desc.idx64 ? 8 : 4;
      osize = desc.off64 ? 8 : 4;
      lo = 48'(desc.index_addr) & ~48'd63;
      hi = 48'(desc.index_addr) + 48'(isize * desc.num_indices);
      watches.push_back(mem.watch_reads(lo, 49'(hi - lo) + 49'd64));
      lo = 48'(desc.offset_addr) & ~48'd63;
      hi = 48'(desc.offset_addr) + 48'(osize * (desc.num_bags + 1));
      watches.push_back(mem.watch_reads(lo, 49'(hi - lo) + 49'd64));
      if (desc.mode == MODE_WSUM) begin
        lo = 48'(desc.weight_addr) & ~48'd63;
        hi = 48'(desc.weight_addr) + 48'(4 * desc.num_indices);
        watches.push_back(mem.watch_reads(lo, 49'(hi - lo) + 49'd64));
      end
    endfunction

    function int unsigned watched_out(ref int watches[$]);
      int unsigned total;
      total = 0;
      foreach (watches[i]) total += mem.ar_watch_out[watches[i]];
      return total;
    endfunction

    function longint unsigned watched_hits(ref int watches[$]);
      longint unsigned total;
      total = 0;
      foreach (watches[i]) total += mem.ar_watch_hits[watches[i]];
      return total;
    endfunction

    // One job run per offset, ABORT written from two cycles before the doorbell to 40 cycles
    // after it. Offsets -1 to 1 cannot be made, because one APB port needs two cycles per access.
    // Three other queues, one of them in the same domain, fetch and run jobs meanwhile.
    task test_abort_grant();
      localparam int ABORT_Q = 5;
      localparam int ABORT_D = 2;
      localparam int JOBS = 3;
      int others [3] = '{4, 9, 13};
      int other_domain [3] = '{ABORT_D, 4, 6};
      int other_slot [3] = '{2, 0, 0};
      desc_t jobs[$];
      desc_t desc;
      int watches[$];
      int fixed_watches;
      int desc_watch;
      int waits;
      int log_start;
      int unsigned started;
      int unsigned aborted;
      int unsigned runs;
      int unsigned total_started;
      int unsigned total_aborted;
      longint unsigned grant0;
      longint unsigned grant_hits;
      longint unsigned desc_reads0;
      longint unsigned desc_reads;
      longint unsigned reads_done;
      longint unsigned writes_done;
      logic [31:0] value;
      logic [31:0] count0;
      string hit_offsets;

      setup_domain(ABORT_D);
      setup_domain(4, 2);
      setup_domain(6);
      setup_slot(ABORT_D, 0, 128, 128, 64, FMT_BF16);
      setup_slot(ABORT_D, 1, 96, 72, 16, FMT_FP32);
      setup_slot(ABORT_D, 2, 128, 256, 128, FMT_FP16);
      setup_slot(4, 0, 128, 64, 32, FMT_INT8);
      setup_slot(6, 0, 128, 256, 64, FMT_FP32);
      setup_queue(ABORT_Q, ABORT_D, 3);
      foreach (others[i]) setup_queue(others[i], other_domain[i], 4);
      apb_write(qreg(ABORT_Q, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      apb_write(qreg(ABORT_Q, QREG_CTRL), 32'd0);
      mem.write_log = 1'b1;

      // Fast descriptor reads put the first job starts and the third descriptor fetch inside the window
      mem.add_latency_region(q_ring[ABORT_Q], 49'(64 << q_log2[ABORT_Q]), 4, 16);

      // Reads of the aborted queue: its descriptors, its two slots and then each job's arrays
      desc_watch = mem.watch_reads(q_ring[ABORT_Q], 64 * JOBS);
      watches.push_back(desc_watch);
      for (int s = 0; s < 2; s++)
        watches.push_back(mem.watch_reads(table_base(ABORT_D, s),
                                          49'(slots[ABORT_D][s].rows * slots[ABORT_D][s].stride)));
      fixed_watches = watches.size();

      runs = 0;
      total_started = 0;
      total_aborted = 0;
      grant_hits = 0;
      hit_offsets = "";
      for (int offset = -2; offset <= 40; offset++) begin
        if (offset > -2 && offset < 2) continue;

        // Rows of the other queues in flight, and one more job each to ring with the doorbell
        foreach (others[i]) begin
          random_job(others[i], other_slot[i], desc, 4, 10);
          post_job(desc);
        end
        wait_cycles(urange(50, 250));
        foreach (others[i]) begin
          random_job(others[i], other_slot[i], desc, 4, 10);
          post_job(desc, 1'b0);
        end

        // The aborted queue enabled afresh with jobs the model does not see yet
        apb_write(qreg(ABORT_Q, QREG_IRQ_STATUS), 32'h7, USER);
        apb_write(qreg(ABORT_Q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
        read_reg(qreg(ABORT_Q, QREG_CPL_COUNT), count0);
        q_tail[ABORT_Q] = 0;
        q_posted[ABORT_Q] = count0;
        log_start = mem.wlog_id.size();
        save_region(q_cpl[ABORT_Q], 16 << q_log2[ABORT_Q]);
        jobs.delete();
        watches = watches[0:fixed_watches-1];
        for (int j = 0; j < JOBS; j++) begin
          random_job(ABORT_Q, urand(2), desc, 4, 10);
          save_job(desc);
          watch_job_reads(desc, watches);
          jobs.push_back(desc);
          post_job(desc, 1'b0);
        end

        // Doorbells, then the timed pair
        grant0 = vif.abort_grant_count;
        desc_reads0 = mem.ar_watch_hits[desc_watch];
        foreach (others[i]) ring_doorbell(others[i]);
        doorbell_abort(ABORT_Q, offset);

        // Nothing of the queue in flight once ABORT_DONE is up
        waits = 0;
        while (!vif.irq[ABORT_Q]) begin
          @(negedge vif.clk);
          waits++;
          if (waits > 100000) $fatal(1, "tb: offset %0d, no ABORT_DONE", offset);
        end
        if (watched_out(watches) != 0 || mem.wr_out_q[ABORT_Q] != 0)
          $fatal(1, "tb: offset %0d, ABORT_DONE with %0d reads and %0d writes of queue %0d in flight", offset,
                 watched_out(watches), mem.wr_out_q[ABORT_Q], ABORT_Q);
        reads_done = watched_hits(watches);
        writes_done = mem.aw_count_q[ABORT_Q];
        desc_reads = mem.ar_watch_hits[desc_watch] - desc_reads0;
        read_reg(qreg(ABORT_Q, QREG_STATUS), value);
        if (value != 0) $fatal(1, "tb: offset %0d, STATUS %h after ABORT_DONE", offset, value);
        read_reg(qreg(ABORT_Q, QREG_HEAD), value);
        started = value;
        if (started > JOBS || (offset < 0 && (started != 0 || desc_reads != 0)))
          $fatal(1, "tb: offset %0d, HEAD %0d and %0d descriptor reads", offset, started, desc_reads);

        // The model runs the started jobs and takes the abort and the doorbell in the block's order
        if (offset > 0) begin
          void'(emp_model_apb_write(32'(qreg(ABORT_Q, QREG_TAIL)), started, 32'hF, 32'(USER)));
          void'(emp_model_apb_write(32'(qreg(ABORT_Q, QREG_CTRL)), 32'd1 << QCTRL_ABORT_BIT, 32'hF, 32'(PRIV)));
        end else begin
          void'(emp_model_apb_write(32'(qreg(ABORT_Q, QREG_CTRL)), 32'd1 << QCTRL_ABORT_BIT, 32'hF, 32'(PRIV)));
        end
        void'(emp_model_apb_write(32'(qreg(ABORT_Q, QREG_TAIL)), q_tail[ABORT_Q], 32'hF, 32'(USER)));

        // Records, outputs, log and registers of the aborted queue
        check_record_writes(ABORT_Q, log_start, started);
        check_abort_records(ABORT_Q, jobs, started, aborted);
        check_abort_log(ABORT_Q, jobs, started);
        read_reg(qreg(ABORT_Q, QREG_IRQ_STATUS), value);
        if (value[2:0] != {1'b1, aborted != 0, started != 0})
          $fatal(1, "tb: offset %0d, IRQ_STATUS %h with %0d records, %0d aborted", offset, value, started, aborted);
        apb_write(qreg(ABORT_Q, QREG_IRQ_STATUS), 32'h7, USER);
        compare_reg(qreg(ABORT_Q, QREG_CTRL), "CTRL after the abort");
        compare_reg(qreg(ABORT_Q, QREG_HEAD), "HEAD after the abort");
        compare_reg(qreg(ABORT_Q, QREG_TAIL), "TAIL after the abort");
        compare_reg(qreg(ABORT_Q, QREG_CPL_COUNT), "CPL_COUNT after the abort");

        // The model takes what the abort left, the other queues finish, and all memory must match
        foreach (jobs[j])
          model_take_region(48'(jobs[j].out_addr) - GUARD_BYTES, out_bytes_of(jobs[j]) + 2 * GUARD_BYTES);
        model_take_region(q_cpl[ABORT_Q], 16 << q_log2[ABORT_Q]);
        wait_idle();
        check_memory();
        if (watched_hits(watches) != reads_done || mem.aw_count_q[ABORT_Q] != writes_done)
          $fatal(1, "tb: offset %0d, queue %0d made AXI traffic after ABORT_DONE", offset, ABORT_Q);

        $display("tb: offset %0d: %0d descriptor reads, %0d of %0d jobs started, %0d aborted, %0d in the grant cycle",
                 offset, desc_reads, started, JOBS, aborted, vif.abort_grant_count - grant0);
        if (vif.abort_grant_count != grant0) hit_offsets = {hit_offsets, $sformatf(" %0d", offset)};
        grant_hits += vif.abort_grant_count - grant0;
        total_started += started;
        total_aborted += aborted;
        runs++;
      end

      $display("abort_grant: %0d runs, %0d jobs started, %0d aborted, %0d ABORTs in the descriptor grant cycle",
               runs, total_started, total_aborted, grant_hits);
      $display("abort_grant: grant cycle reached at offsets%s", hit_offsets);
      if (grant_hits == 0) $fatal(1, "tb: no offset put ABORT in the queue's descriptor grant cycle");

      reenable_and_run(ABORT_Q, 0, count0 + started, jobs);
      check_all();
    endtask
