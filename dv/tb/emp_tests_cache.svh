// Row cache tests, included in the environment class

    localparam int CACHE_INVAL_TIMEOUT = 20000;

    // +CACHE_OFF runs the same tests with CACHEABLE clear in every slot
    function bit cacheable(input bit on);
      return on && !$test$plusargs("CACHE_OFF");
    endfunction

    // Table read bytes counted by a watched range
    function longint unsigned watched_bytes(input int watch);
      return longint'(mem.ar_watch_beats[watch]) * LINE_BYTES;
    endfunction

    function logic [31:0] slot_bit(input int d, input int s);
      return 32'd1 << (SLOTS_PER_DOMAIN * d + s);
    endfunction

    // A sweep walks 256 sets, so the pending bits must still read back set right after the request
    task cache_expect_pending(input logic [31:0] slots, input string what);
      logic [31:0] pending;
      read_reg(REG_CACHE_INVAL, pending);
      if ((pending & slots) != slots) $fatal(1, "tb: CACHE_INVAL reads %h right after %s, expected %h pending", pending, what, slots);
    endtask

    task cache_inval(input logic [31:0] slots);
      apb_write(REG_CACHE_INVAL, slots);
      cache_expect_pending(slots, "the CACHE_INVAL write");
    endtask

    task cache_inval_wait(input logic [31:0] slots);
      logic [31:0] pending;
      for (int waits = 0; ; waits += 20) begin
        read_reg(REG_CACHE_INVAL, pending);
        if ((pending & slots) == 0) break;
        if (waits > CACHE_INVAL_TIMEOUT) $fatal(1, "tb: CACHE_INVAL still %h after %0d cycles", pending, waits);
        wait_cycles(20);
      end
    endtask

    // Stops a queue taking jobs and waits until it is inactive
    task cache_disable_queue(input int q);
      logic [31:0] status;
      apb_write(qreg(q, QREG_CTRL), 32'd0);
      for (int waits = 0; ; waits += 20) begin
        read_reg(qreg(q, QREG_STATUS), status);
        if (!status[QSTATUS_BUSY_BIT]) break;
        if (waits > IDLE_TIMEOUT) $fatal(1, "tb: queue %0d still busy after disable", q);
        wait_cycles(20);
      end
    endtask

    // An enable restarts HEAD and TAIL at zero and keeps CPL_COUNT
    task cache_enable_queue(input int q);
      logic [31:0] count;
      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      read_reg(qreg(q, QREG_CPL_COUNT), count);
      q_tail[q] = 0;
      q_posted[q] = count;
    endtask

    // Writes ABORT and waits for ABORT_DONE. Other queues of the domain keep
    // reading, so the domain's reads in flight are not checked here.
    task cache_abort(input int q, input int timeout);
      logic [31:0] value;
      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      for (int waits = 0; !vif.irq[q]; waits++) begin
        if (waits > timeout) $fatal(1, "tb: queue %0d no ABORT_DONE %0d cycles after ABORT", q, timeout);
        @(negedge vif.clk);
      end
      $display("tb: queue %0d ABORT_DONE at cycle %0d, queue writes in flight %0d", q, vif.cycle, mem.wr_out_q[q]);
      if (mem.wr_out_q[q] != 0) $fatal(1, "tb: ABORT_DONE with %0d writes of queue %0d in flight", mem.wr_out_q[q], q);
      read_reg(qreg(q, QREG_STATUS), value);
      if (value[QSTATUS_BUSY_BIT] || value[QSTATUS_ABORTING_BIT])
        $fatal(1, "tb: queue %0d STATUS %h after ABORT_DONE", q, value);
    endtask

    task cache_set_way_mask(input int d, input logic [3:0] mask);
      apb_write(dreg(d, DREG_WAY_MASK), 32'(mask));
    endtask

    task cache_set_quota(input int d, input int unsigned tag_max, input int unsigned tag_rsv,
                         input int unsigned line_max, input int unsigned line_rsv);
      apb_write(dreg(d, DREG_TAG_MAX), tag_max);
      apb_write(dreg(d, DREG_TAG_RSV), tag_rsv);
      apb_write(dreg(d, DREG_LINE_MAX), line_max);
      apb_write(dreg(d, DREG_LINE_RSV), line_rsv);
    endtask

    function void cache_pool(ref longint pool[$], input int unsigned first, input int unsigned count);
      pool.delete();
      for (int unsigned i = 0; i < count; i++) pool.push_back(longint'(first + i));
    endfunction

    // Bags of one length over rows drawn from a pool
    function void cache_pool_bags(input longint pool[$], input int unsigned num_bags, input int unsigned bag_len,
                                  ref int unsigned lens[$], ref longint rows[$]);
      lens.delete();
      rows.delete();
      for (int unsigned b = 0; b < num_bags; b++) begin
        lens.push_back(bag_len);
        for (int unsigned i = 0; i < bag_len; i++) rows.push_back(pool[urand(pool.size())]);
      end
    endfunction

    task cache_pool_job(input int q, input int slot, input longint pool[$], input int unsigned num_bags,
                        input int unsigned bag_len, output desc_t desc);
      int unsigned lens[$];
      longint rows[$];
      cache_pool_bags(pool, num_bags, bag_len, lens, rows);
      build_job(q, slot, urand(4), urand(2), urand(2), urand(2), lens, rows, desc);
    endtask

    // A few hot rows read by many bags. The same bags run once through a slot
    // with CACHEABLE clear and once through a cacheable slot on the same table.
    task test_cache_hot();
      desc_t desc;
      desc_t plain_jobs[$];
      desc_t cached_jobs[$];
      int unsigned lens[$];
      longint rows[$];
      longint pool[$];
      logic [47:0] base;
      int watch;
      int mode;
      longint unsigned plain_bytes;
      longint unsigned cached_bytes;
      longint unsigned start;
      base = table_base(0, 0);
      setup_domain(0);
      setup_slot(0, 0, 64, 256, 128, FMT_BF16, 1'b1, 1'b0, base, cacheable(1'b1));
      setup_slot(0, 1, 64, 256, 128, FMT_BF16, 1'b0, 1'b0, base, cacheable(1'b0));
      setup_queue(0, 0, 4);
      watch = mem.watch_reads(base, 64 * 256);
      cache_pool(pool, 0, 16);

      for (int j = 0; j < 6; j++) begin
        cache_pool_bags(pool, 24, 8, lens, rows);
        mode = urand(4);
        build_job(0, 1, mode, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        plain_jobs.push_back(desc);
        build_job(0, 0, mode, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        cached_jobs.push_back(desc);
      end

      start = watched_bytes(watch);
      foreach (plain_jobs[j]) post_job(plain_jobs[j]);
      wait_idle();
      plain_bytes = watched_bytes(watch) - start;

      start = watched_bytes(watch);
      foreach (cached_jobs[j]) post_job(cached_jobs[j]);
      wait_idle();
      cached_bytes = watched_bytes(watch) - start;

      check_all();
      $display("cache_hot: table read bytes %0d with the cache off (CACHEABLE clear), %0d with the cache on",
               plain_bytes, cached_bytes);
      if (plain_bytes == 0) $fatal(1, "tb: no table reads counted");
      if (cached_bytes * 4 > plain_bytes)
        $fatal(1, "tb: the cacheable slot read %0d bytes of the table, more than a quarter of %0d", cached_bytes,
               plain_bytes);
    endtask

    // Domain 0 misses on hot rows with long memory latency, domain 1 then reads
    // the same rows and merges into those misses, and domain 0's queue is
    // aborted while the fills are out. The second queue of each domain goes on.
    task test_cache_abort_merge();
      desc_t jobs[$];
      desc_t desc;
      longint pool[$];
      logic [47:0] base;
      logic [31:0] head;
      int watch;
      int unsigned aborted;
      base = table_base(0, 0);
      setup_domain(0);
      setup_domain(1);
      cache_set_quota(0, 96, 0, 160, 0);
      cache_set_quota(1, 256, 64, 512, 160);
      setup_slot(0, 0, 128, 256, 128, FMT_BF16, 1'b1, 1'b0, base, cacheable(1'b1));
      setup_slot(1, 0, 128, 256, 128, FMT_BF16, 1'b0, 1'b0, base, cacheable(1'b1));
      setup_queue(0, 0, 3);
      setup_queue(8, 0, 4);
      setup_queue(1, 1, 4);
      setup_queue(9, 1, 4);
      apb_write(qreg(0, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      mem.write_log = 1'b1;
      mem.add_latency_region(base, 49'(128 * 256), 1500, 2500);
      watch = mem.watch_reads(base, 128 * 256);
      cache_pool(pool, 0, 24);

      // The job to abort runs alone until its first misses are out
      cache_pool_job(0, 0, pool, 16, 16, desc);
      save_job(desc);
      save_region(q_cpl[0], 16 << q_log2[0]);
      jobs.push_back(desc);
      post_job(jobs[0]);
      for (int waits = 0; mem.ar_watch_hits[watch] < 16; waits++) begin
        if (waits > 20000) $fatal(1, "tb: queue 0 sent no row reads");
        wait_cycles(1);
      end
      read_reg(qreg(0, QREG_HEAD), head);
      if (head != 1) $fatal(1, "tb: queue 0 HEAD %0d with its row reads out", head);

      // Both domains read the same rows while domain 0's fills are in flight
      for (int j = 0; j < 2; j++) begin
        cache_pool_job(1, 0, pool, 8, 8, desc);
        post_job(desc);
        cache_pool_job(9, 0, pool, 6, 8, desc);
        post_job(desc);
        cache_pool_job(8, 0, pool, 6, 8, desc);
        post_job(desc);
      end
      wait_cycles(700);
      $display("tb: abort at cycle %0d, %0d table reads issued, %0d in flight", vif.cycle, mem.ar_watch_hits[watch],
               mem.ar_watch_out[watch]);
      if (mem.ar_watch_out[watch] == 0) $fatal(1, "tb: no table read in flight at the abort");
      cache_abort(0, 100000);

      // The other queues go on after the abort
      for (int j = 0; j < 2; j++) begin
        cache_pool_job(1, 0, pool, 8, 8, desc);
        post_job(desc);
        cache_pool_job(8, 0, pool, 8, 8, desc);
        post_job(desc);
      end
      wait_idle();
      check_record_writes(0, 0, 1);
      check_abort_records(0, jobs, 1, aborted);
      check_abort_log(0, jobs, 1);
      check_abort_registers(0, 1, 0, aborted);
      if (aborted == 0) $fatal(1, "tb: the job on queue 0 completed before the abort");
      reenable_and_run(0, 0, 1, jobs);
      check_all();
      $display("cache_abort_merge: %0d table read bytes", watched_bytes(watch));
    endtask

    // SLVERR on the fill of the third line of a four-line row, read by domain 0
    // while domain 1 waits on the same line. Memory fails that one read only,
    // so domain 0's job faults and domain 1's jobs complete with exact results.
    task test_cache_slverr_merge();
      desc_t desc;
      longint pool[$];
      longint rows[$];
      int unsigned lens[$];
      logic [47:0] base;
      logic [47:0] bad_line;
      int watch;
      base = table_base(0, 0);
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 64, 256, 128, FMT_BF16, 1'b1, 1'b0, base, cacheable(1'b1));
      setup_slot(1, 0, 64, 256, 128, FMT_BF16, 1'b0, 1'b0, base, cacheable(1'b1));
      setup_slot(1, 1, 64, 256, 128, FMT_BF16, 1'b1, 1'b0, table_base(1, 1), cacheable(1'b1));
      setup_queue(0, 0, 4);
      setup_queue(8, 0, 4);
      setup_queue(1, 1, 4);
      setup_queue(9, 1, 4);
      bad_line = row_addr(0, 0, 5) + 48'(2 * LINE_BYTES);
      mem.add_latency_region(row_addr(0, 0, 5), 49'(256), 3000, 3000);
      mem.add_read_error_once(bad_line, 0, 1, AXI_RESP_SLVERR);
      watch = mem.watch_reads(row_addr(0, 0, 5), 256);

      // Domain 0 reads row 5 in its second bag. The model runs the job at the
      // doorbell, so the error region is set only around that doorbell.
      cache_pool(pool, 6, 24);
      lens = '{6, 6, 6};
      for (int i = 0; i < 18; i++) rows.push_back(pool[urand(pool.size())]);
      rows[8] = 5;
      rows[10] = 5;
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      emp_model_set_read_error(64'(bad_line), 64, AXI_RESP_SLVERR);
      post_job(desc);
      emp_model_set_read_error(64'(bad_line), 64, 0);
      for (int waits = 0; mem.ar_watch_hits[watch] == 0; waits++) begin
        if (waits > 20000) $fatal(1, "tb: domain 0 did not read row 5");
        wait_cycles(1);
      end

      // Domain 1 reads row 5 often while the failing fill is out
      pool.push_back(5);
      pool.push_back(5);
      pool.push_back(5);
      for (int j = 0; j < 3; j++) begin
        cache_pool_job(1, 0, pool, 6, 6, desc);
        post_job(desc);
        random_job(9, 1, desc, 6, 8);
        post_job(desc);
        random_job(8, 0, desc, 4, 6);
        if (urand(2) == 0) post_job(desc);
      end
      check_all();
      $display("cache_slverr_merge: %0d reads of row 5, %0d error beats", mem.ar_watch_hits[watch],
               mem.rd_error_beats);
      if (mem.rd_error_beats != 1) $fatal(1, "tb: %0d error beats, the memory fails one read", mem.rd_error_beats);
    endtask

    // Table memory changes between jobs. The slots are then rewritten (queues
    // disabled) or invalidated through CACHE_INVAL, and the next jobs are posted
    // at once, before the sweep ends, and must see only the new contents.
    task test_cache_rewrite();
      desc_t desc;
      longint pool[$];
      byte unsigned data[$];
      logic [31:0] both;
      logic [47:0] shared;
      int watch;
      longint unsigned start;
      shared = table_base(0, 0);
      setup_domain(0);
      setup_domain(2);
      setup_slot(0, 0, 32, 256, 128, FMT_BF16, 1'b1, 1'b0, shared, cacheable(1'b1));
      setup_slot(2, 0, 32, 256, 128, FMT_BF16, 1'b0, 1'b0, shared, cacheable(1'b1));
      setup_queue(0, 0, 4);
      setup_queue(2, 2, 4);
      watch = mem.watch_reads(shared, 32 * 256);
      both = slot_bit(0, 0) | slot_bit(2, 0);
      cache_pool(pool, 0, 32);

      for (int round = 0; round < 4; round++) begin
        for (int j = 0; j < 2; j++) begin
          cache_pool_job(0, 0, pool, 8, 8, desc);
          post_job(desc);
          cache_pool_job(2, 0, pool, 8, 8, desc);
          post_job(desc);
        end
        wait_idle();

        // New contents for every row while no job reads the table
        for (int r = 0; r < 32; r++) begin
          data.delete();
          rand_row(data, FMT_BF16, 128, 1'b0);
          write_row(0, 0, r, data);
        end

        start = watched_bytes(watch);
        if (round % 2 == 0) begin
          // Slot registers rewritten with their own values, which is enough to invalidate
          cache_disable_queue(0);
          cache_disable_queue(2);
          apb_write(sreg(0, 0, SREG_ROWS), 32'd32);
          apb_write(sreg(2, 0, SREG_BASE_LO), shared[31:0]);
          cache_expect_pending(both, "the slot register writes");
          cache_enable_queue(0);
          cache_enable_queue(2);
        end else begin
          cache_inval(both);
        end
        for (int j = 0; j < 2; j++) begin
          cache_pool_job(0, 0, pool, 8, 8, desc);
          post_job(desc);
          cache_pool_job(2, 0, pool, 8, 8, desc);
          post_job(desc);
        end
        cache_inval_wait(both);
        wait_idle();
        $display("cache_rewrite: round %0d read %0d table bytes after the invalidation", round,
                 watched_bytes(watch) - start);
        if (watched_bytes(watch) == start) $fatal(1, "tb: no table reads after the invalidation in round %0d", round);
      end
      check_all();
    endtask

    // Domain 0 keeps a hot set in ways 0 and 1 while domain 1 streams a large
    // table through ways 2 and 3. The last pass over the hot set, run while
    // domain 1 streams again, reads little from memory.
    task test_cache_waymask();
      desc_t desc;
      longint hot[$];
      longint cold[$];
      int watch;
      longint unsigned first_pass;
      longint unsigned warm_pass;
      longint unsigned second_pass;
      longint unsigned start;
      setup_domain(0);
      setup_domain(1);
      cache_set_way_mask(0, 4'b0011);
      cache_set_way_mask(1, 4'b1100);
      setup_slot(0, 0, 64, 256, 128, FMT_BF16, 1'b1, 1'b0, table_base(0, 0), cacheable(1'b1));
      setup_slot(1, 0, 2048, 256, 128, FMT_BF16, 1'b1, 1'b0, table_base(1, 0), cacheable(1'b1));
      setup_queue(0, 0, 4);
      setup_queue(1, 1, 4);
      setup_queue(9, 1, 4);
      watch = mem.watch_reads(table_base(0, 0), 64 * 256);
      cache_pool(hot, 0, 64);
      cache_pool(cold, 0, 2048);

      start = watched_bytes(watch);
      for (int j = 0; j < 3; j++) begin
        cache_pool_job(0, 0, hot, 16, 8, desc);
        post_job(desc);
      end
      wait_idle();
      first_pass = watched_bytes(watch) - start;

      // A warm pass alone shows what the hot set reads once installed
      start = watched_bytes(watch);
      for (int j = 0; j < 3; j++) begin
        cache_pool_job(0, 0, hot, 16, 8, desc);
        post_job(desc);
      end
      wait_idle();
      warm_pass = watched_bytes(watch) - start;

      // Domain 1 alone, then together with domain 0's next pass
      for (int j = 0; j < 4; j++) begin
        cache_pool_job(1, 0, cold, 16, 16, desc);
        post_job(desc);
        cache_pool_job(9, 0, cold, 16, 16, desc);
        post_job(desc);
      end
      wait_idle();
      start = watched_bytes(watch);
      for (int j = 0; j < 3; j++) begin
        cache_pool_job(1, 0, cold, 16, 16, desc);
        post_job(desc);
        cache_pool_job(0, 0, hot, 16, 8, desc);
        post_job(desc);
        cache_pool_job(9, 0, cold, 16, 16, desc);
        post_job(desc);
      end
      wait_idle();
      second_pass = watched_bytes(watch) - start;

      check_all();
      $display("cache_waymask: hot table read bytes %0d on the first pass, %0d on a warm pass, %0d while domain 1 streamed",
               first_pass, warm_pass, second_pass);
      if (first_pass == 0) $fatal(1, "tb: no hot table reads counted");
      if (second_pass * 4 > first_pass)
        $fatal(1, "tb: the pass over the hot set read %0d bytes while domain 1 streamed, more than a quarter of the first pass (%0d)",
               second_pass, first_pass);
      if (second_pass > 2 * warm_pass + 16 * LINE_BYTES)
        $fatal(1, "tb: the hot set read %0d bytes while domain 1 streamed against %0d on the warm pass, so domain 1 evicted it",
               second_pass, warm_pass);
    endtask

    // Random jobs on several queues and domains, some slots cacheable, one
    // table shared by four domains, random way masks and invalidations
    task test_cache_random();
      desc_t desc;
      int unsigned fmt;
      int unsigned dim;
      int unsigned stride;
      int unsigned rows;
      int unsigned rb;
      int unsigned remaining [NUM_QUEUES];
      int queues[$];
      int q;
      bit shared;
      for (int d = 0; d < 4; d++) begin
        setup_domain(d, urange(1, 8));
        cache_set_way_mask(d, (urand(4) == 0) ? 4'(urand(16)) : 4'hF);
        for (int s = 0; s < SLOTS_PER_DOMAIN; s++) begin
          // Slot 3 of domains 1 to 3 reads the table of domain 0 slot 3
          shared = (s == 3 && d > 0);
          if (shared) begin
            fmt = slots[0][3].fmt;
            dim = slots[0][3].dim;
            stride = slots[0][3].stride;
            rows = slots[0][3].rows;
          end else begin
            fmt = urand(4);
            dim = 8 * (urand(6) == 0 ? 64 : urange(1, 24));
            rb = row_bytes(fmt, dim);
            stride = urand(5) == 0 ? 4 * urange(1, (rb + 3) / 4) : ((rb + 3) & ~3) + 4 * urand(20);
            rows = urange(20, 150);
          end
          setup_slot(d, s, rows, stride, dim, fmt, !shared, urand(2), shared ? table_base(0, 3) : table_base(d, s),
                     cacheable(s == 3 || urand(2) == 1));
        end
      end
      queues = '{0, 1, 2, 3, 5, 9, 14};
      foreach (queues[i]) begin
        setup_queue(queues[i], i % 4, urange(2, 4), queues[i] == 9, queues[i] == 14);
        remaining[queues[i]] = 8;
      end
      for (int n = 0; n < 8 * queues.size(); n++) begin
        do q = queues[urand(queues.size())]; while (remaining[q] == 0);
        remaining[q]--;
        random_job(q, urand(SLOTS_PER_DOMAIN), desc, 6, 10, (q == 9 && urand(4) == 0) ? 3 : (q == 2 ? 5 : 0));
        post_job(desc);
        // An invalidation without a memory change only costs reads
        if (urand(8) == 0) apb_write(REG_CACHE_INVAL, urand(1 << 16));
      end
      check_all();
    endtask

    // The cache holds hot rows when reset arrives in mid-traffic. The table is
    // then rewritten without an invalidation, because a reset empties the
    // cache, and the next jobs must see only the new rows.
    task test_cache_reset();
      desc_t desc;
      longint pool[$];
      longint unsigned written;
      longint unsigned start;
      byte unsigned data[$];
      logic [47:0] base;
      int watch;
      base = table_base(0, 0);
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 32, 256, 128, FMT_BF16, 1'b1, 1'b0, base, cacheable(1'b1));
      setup_slot(1, 0, 32, 256, 128, FMT_BF16, 1'b0, 1'b0, base, cacheable(1'b1));
      setup_queue(0, 0, 3);
      setup_queue(1, 1, 3);
      watch = mem.watch_reads(base, 32 * 256);
      cache_pool(pool, 0, 16);
      for (int j = 0; j < 2; j++) begin
        cache_pool_job(0, 0, pool, 8, 8, desc);
        post_job(desc);
        cache_pool_job(1, 0, pool, 8, 8, desc);
        post_job(desc);
      end
      wait_idle();
      written = mem.w_beats;
      for (int j = 0; j < 3; j++) begin
        cache_pool_job(0, 0, pool, 8, 8, desc);
        post_job(desc, j == 2);
        cache_pool_job(1, 0, pool, 8, 8, desc);
        post_job(desc, j == 2);
      end
      // The pool rows hit by now, so one read in flight is enough
      for (int waits = 0; mem.w_beats < written + 8 || mem.rd_outstanding == 0; waits++) begin
        if (waits > 200000) $fatal(1, "tb: no traffic to reset into");
        @(posedge vif.clk);
      end
      @(posedge vif.clk);
      #3;
      vif.rst_n = 1'b0;
      emp_model_reset();
      tb_state_reset();
      mem.clear_errors();
      repeat (4) @(posedge vif.clk);
      model_sync_memory();
      apb_write(dreg(0, DREG_WEIGHT), 32'd1, PRIV, 4'hF, 1'b1, 1'b1);

      // New rows, and the same slots programmed again without their table fill
      for (int r = 0; r < 32; r++) begin
        data.delete();
        rand_row(data, FMT_BF16, 128, 1'b0);
        mem_write_bytes(base + 48'(256 * r), data);
      end
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 32, 256, 128, FMT_BF16, 1'b0, 1'b0, base, cacheable(1'b1));
      setup_slot(1, 0, 32, 256, 128, FMT_BF16, 1'b0, 1'b0, base, cacheable(1'b1));
      setup_queue(0, 0, 3);
      setup_queue(1, 1, 3);
      start = watched_bytes(watch);
      for (int j = 0; j < 2; j++) begin
        cache_pool_job(0, 0, pool, 8, 8, desc);
        post_job(desc);
        cache_pool_job(1, 0, pool, 8, 8, desc);
        post_job(desc);
      end
      check_all();
      $display("cache_reset: %0d table read bytes after the reset", watched_bytes(watch) - start);
      if (watched_bytes(watch) == start) $fatal(1, "tb: no table reads after the reset");
    endtask

    // Rows of a cacheable slot are read one line per burst, whatever the
    // format, stride or way mask, while a slot with CACHEABLE clear on the
    // same table reads whole rows. The memory counts each burst that starts in
    // a watched range and each of its beats, so the two counts are equal
    // exactly when every burst was one beat.
    task test_cache_bursts();
      desc_t desc;
      longint pool[$];
      int watch[3];
      int unsigned bursts;
      int unsigned beats;
      logic [47:0] wide;
      wide = table_base(0, 0);
      setup_domain(0);
      setup_domain(1);
      cache_set_way_mask(1, 4'b0000);

      // FP32 rows of 33 lines that cross 4 KB, overlapping INT8 rows (rows 9
      // and 25 split their scale and bias) and BF16 rows that straddle two lines
      setup_slot(0, 0, 40, 2052, 512, FMT_FP32, 1'b1, 1'b0, wide, cacheable(1'b1));
      setup_slot(0, 1, 40, 2052, 512, FMT_FP32, 1'b0, 1'b0, wide, 1'b0);
      setup_slot(0, 2, 30, 100, 120, FMT_INT8, 1'b1, 1'b0, table_base(0, 2), cacheable(1'b1));
      setup_slot(0, 3, 60, 72, 32, FMT_BF16, 1'b1, 1'b0, table_base(0, 3), cacheable(1'b1));
      setup_slot(1, 0, 40, 2052, 512, FMT_FP32, 1'b0, 1'b0, wide, cacheable(1'b1));
      setup_queue(0, 0, 4);
      setup_queue(8, 0, 4);
      setup_queue(1, 1, 4);
      watch[0] = mem.watch_reads(wide, 40 * 2052);
      watch[1] = mem.watch_reads(table_base(0, 2), 30 * 100 + 28);
      watch[2] = mem.watch_reads(table_base(0, 3), 60 * 72);

      // Cacheable slots, domain 1 with no ways of its own. The first round runs
      // while the slots' invalidations from setup are pending, so its lines
      // are read uncached. The second runs after the sweeps, with fills,
      // merges and hits.
      cache_pool(pool, 0, 30);
      for (int round = 0; round < 2; round++) begin
        if (round == 1) cache_inval_wait(slot_bit(0, 0) | slot_bit(0, 2) | slot_bit(0, 3) | slot_bit(1, 0));
        for (int j = 0; j < 4; j++) begin
          cache_pool_job(0, j % 2 == 0 ? 0 : 2, pool, 3, 4, desc);
          post_job(desc);
          cache_pool_job(8, 3, pool, 3, 4, desc);
          post_job(desc);
          random_job(j % 2 == 0 ? 8 : 0, j % 2 == 0 ? 3 : 2, desc, 4, 8);
          post_job(desc);
          cache_pool_job(1, 0, pool, 3, 4, desc);
          post_job(desc);
        end
        wait_idle();
        $display("cache_bursts: round %0d, %0d table bursts in all", round,
                 mem.ar_watch_hits[watch[0]] + mem.ar_watch_hits[watch[1]] + mem.ar_watch_hits[watch[2]]);
      end
      foreach (watch[i]) begin
        $display("cache_bursts: cacheable table %0d, %0d bursts and %0d beats", i, mem.ar_watch_hits[watch[i]],
                 mem.ar_watch_beats[watch[i]]);
        if (mem.ar_watch_hits[watch[i]] == 0) $fatal(1, "tb: no reads of cacheable table %0d", i);
        if (cacheable(1'b1) && mem.ar_watch_beats[watch[i]] != mem.ar_watch_hits[watch[i]])
          $fatal(1, "tb: cacheable table %0d read in %0d bursts of %0d beats, not one line per burst", i,
                 mem.ar_watch_hits[watch[i]], mem.ar_watch_beats[watch[i]]);
      end

      // The same table through the slot with CACHEABLE clear
      bursts = mem.ar_watch_hits[watch[0]];
      beats = mem.ar_watch_beats[watch[0]];
      cache_pool(pool, 1, 15);
      for (int j = 0; j < 2; j++) begin
        cache_pool_job(0, 1, pool, 4, 4, desc);
        post_job(desc);
      end
      wait_idle();
      bursts = mem.ar_watch_hits[watch[0]] - bursts;
      beats = mem.ar_watch_beats[watch[0]] - beats;
      $display("cache_bursts: the same table uncached, %0d bursts and %0d beats", bursts, beats);
      if (beats <= bursts) $fatal(1, "tb: rows of 33 lines read without a burst longer than one line");
      check_all();
    endtask


    // Slot 0 of domain 0 moves onto a table that slot 1 has cached, whose
    // rows then change in memory. The slot is rewritten with separate register
    // writes and a CACHE_INVAL while the sweep that the first write started is
    // still walking, with domain 1 keeping the lookups busy. The first sweep
    // covers only rows 0 to 63 of the new table, so rows 64 to 127 come out
    // right only if the slot is swept again over its final extent.
    task test_cache_inval_rewrite();
      desc_t desc;
      longint pool[$];
      longint stream[$];
      longint rows[$];
      int unsigned lens[$];
      byte unsigned data[$];
      logic [47:0] old_base;
      logic [47:0] new_base;
      logic [31:0] cfg;
      int watch;
      longint unsigned start;
      longint unsigned first_bytes;
      longint unsigned pass_bytes;
      int passes;
      old_base = table_base(0, 0);
      new_base = table_base(0, 1);
      setup_domain(0);
      setup_domain(1);

      // Domain 0 holds three ways, exactly the three lines a set gets from its
      // two tables, and domain 1 never evicts them
      cache_set_way_mask(0, 4'b0111);
      cache_set_way_mask(1, 4'b1000);
      setup_slot(0, 0, 64, 256, 128, FMT_BF16, 1'b1, 1'b0, old_base, cacheable(1'b1));
      setup_slot(0, 1, 128, 256, 128, FMT_BF16, 1'b1, 1'b0, new_base, cacheable(1'b1));
      setup_slot(1, 0, 256, 256, 128, FMT_BF16, 1'b1, 1'b0, table_base(1, 0), cacheable(1'b1));
      setup_queue(0, 0, 4);
      setup_queue(1, 1, 4);
      watch = mem.watch_reads(new_base, 128 * 256);
      cache_inval_wait(slot_bit(0, 0) | slot_bit(0, 1) | slot_bit(1, 0));

      // Every row of both tables is read until a pass finds them cached. Lines
      // that find no free MSHR are read uncached and not installed, so one
      // pass is not enough.
      for (passes = 0; passes < 6; passes++) begin
        start = watched_bytes(watch);
        for (int first = 0; first < 128; first += 32) begin
          lens = '{8, 8, 8, 8};
          rows.delete();
          for (int r = first; r < first + 32; r++) rows.push_back(longint'(r));
          build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
          post_job(desc);
          if (first < 64) begin
            build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
            post_job(desc);
          end
        end
        wait_idle();
        pass_bytes = watched_bytes(watch) - start;
        if (passes == 0) first_bytes = pass_bytes;
        $display("cache_inval_rewrite: pass %0d read %0d bytes of the new table", passes, pass_bytes);
        if (pass_bytes * 64 <= first_bytes) break;
      end
      if (cacheable(1'b1) && pass_bytes * 64 > first_bytes)
        $fatal(1, "tb: the last pass read %0d bytes, so the new table is not cached", pass_bytes);

      // Domain 1 streams its own table through the rewrite
      cache_pool(stream, 0, 256);
      for (int j = 0; j < 6; j++) begin
        cache_pool_job(1, 0, stream, 24, 16, desc);
        post_job(desc);
      end

      // New contents for every row of the new table
      for (int r = 0; r < 128; r++) begin
        data.delete();
        rand_row(data, FMT_BF16, 128, 1'b0);
        write_row(0, 1, r, data);
      end

      // The rewrite, with domain 0 idle. The writes are spaced so that the
      // offer of the first one is out before the next arrives, because a
      // request while an offer is being formed only restarts the forming.
      cache_disable_queue(0);
      cfg = (32'd1 << SLOT_CFG_VALID_BIT) | (32'(cacheable(1'b1)) << SLOT_CFG_CACHE_BIT) |
            (32'(FMT_BF16) << SLOT_CFG_FMT_LSB) | (32'd128 << SLOT_CFG_DIM_LSB);
      start = vif.cycle;
      apb_write(sreg(0, 0, SREG_BASE_LO), new_base[31:0]);
      wait_cycles(8 + urand(24));
      apb_write(REG_CACHE_INVAL, slot_bit(0, 0));
      wait_cycles(8 + urand(24));
      apb_write(sreg(0, 0, SREG_BASE_HI), 32'(new_base[47:32]));
      wait_cycles(8 + urand(24));
      apb_write(sreg(0, 0, SREG_ROWS), 32'd128);
      wait_cycles(8 + urand(24));
      apb_write(sreg(0, 0, SREG_STRIDE), 32'd256);
      wait_cycles(8 + urand(24));
      apb_write(sreg(0, 0, SREG_CFG), cfg);
      cache_expect_pending(slot_bit(0, 0), "the slot rewrite");
      $display("cache_inval_rewrite: six writes in %0d cycles", vif.cycle - start);
      if (vif.cycle - start > 256) $fatal(1, "tb: the rewrite took longer than the shortest sweep");
      slots[0][0].base = new_base;
      slots[0][0].rows = 128;
      cache_enable_queue(0);

      // Jobs posted at once, then more after the last sweep, which would hit
      // stale lines if the final extent had not been swept
      cache_pool(pool, 0, 128);
      for (int j = 0; j < 3; j++) begin
        cache_pool_job(0, 0, pool, 8, 8, desc);
        post_job(desc);
      end
      cache_inval_wait(slot_bit(0, 0));
      for (int first = 0; first < 128; first += 32) begin
        lens = '{8, 8, 8, 8};
        rows.delete();
        for (int r = first; r < first + 32; r++) rows.push_back(longint'(r));
        build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        post_job(desc);
      end
      wait_idle();
      check_all();
    endtask
