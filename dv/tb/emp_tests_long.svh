// Long random run over every queue and domain, included in the environment class

    typedef struct {
      logic [31:0] info;
      logic [63:0] cookie;
      logic [63:0] detail;
    } log_item_t;

    // An abort episode: the queue is drained and disabled, enabled afresh, given jobs that the
    // model does not see, and aborted at a random time
    localparam int EPISODE_NONE = 0;
    localparam int EPISODE_DRAIN = 1;
    localparam int EPISODE_DISABLE = 2;
    localparam int EPISODE_WAITING = 3;
    localparam int EPISODE_ABORTING = 4;

    // Log entries popped from the block, per queue in the order they arrived
    log_item_t seen_log [NUM_QUEUES][$];

    int              episode_state [NUM_QUEUES];
    longint unsigned abort_at [NUM_QUEUES];
    desc_t           abort_jobs [NUM_QUEUES][$];
    logic [31:0]     episode_count0 [NUM_QUEUES];
    int              episode_wlog [NUM_QUEUES];
    int unsigned     aborted_total;
    int unsigned     episodes_done;

    // Model history entries of aborted episodes, and what the block logs in their place
    bit              history_replaced [int];
    int              replace_queue [$];
    int              replace_at [$];
    log_item_t       replace_item [$];

    // Output range of every job by cookie, for the detail of WRITE_ERR
    logic [47:0] out_lo [logic [63:0]];
    logic [47:0] out_hi [logic [63:0]];

    // Pops every entry of the block's log into seen_log
    task drain_log();
      logic [31:0] status;
      logic [31:0] lo;
      logic [31:0] hi;
      log_item_t item;
      read_reg(REG_LOG_STATUS, status);
      if (status[31:16] != 0)
        $fatal(1, "tb: the log dropped %0d entries although the testbench drains it as it goes", status[31:16]);
      for (int i = 0; i < int'(status[4:0]); i++) begin
        read_reg(REG_LOG_INFO, item.info);
        read_reg(REG_LOG_COOKIE_LO, lo);
        read_reg(REG_LOG_COOKIE_HI, hi);
        item.cookie = {hi, lo};
        read_reg(REG_LOG_DETAIL_LO, lo);
        read_reg(REG_LOG_DETAIL_HI, hi);
        item.detail = {hi, lo};
        apb_write_raw(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER);
        seen_log[item.info[11:8]].push_back(item);
      end
    endtask

    function log_item_t history_item(input int idx);
      log_item_t item;
      int unsigned info;
      longint unsigned cookie;
      longint unsigned detail;
      emp_model_history_get(idx, info, cookie, detail);
      item.info = info;
      item.cookie = cookie;
      item.detail = detail;
      return item;
    endfunction

    // Slot s of every domain has format s. Strides are packed, line aligned, padded or overlapping.
    task stress_slot(input int d, input int s);
      int unsigned dims [8] = '{8, 16, 24, 40, 64, 128, 256, 512};
      int unsigned dim;
      int unsigned bytes;
      int unsigned stride;
      dim = urand(4) == 0 ? 8 * urange(1, 64) : dims[urand(8)];
      bytes = row_bytes(s, dim);
      case (urand(4))
        0: stride = (bytes + 3) & ~3;
        1: stride = (bytes + 63) & ~63;
        2: stride = ((bytes + 3) & ~3) + 4 * urange(1, 20);
        default: stride = bytes > 8 ? (bytes / 2) & ~3 : 4;
      endcase
      setup_slot(d, s, urange(24, 160), stride, dim, s, 1'b1, urand(3) == 0, '0, urand(3) == 0);
    endtask

    // Random job, with an array read error or an output write error now and then
    task stress_job(input int q, input bit write_errors, output desc_t desc);
      int unsigned isize;
      int unsigned osize;
      int unsigned pick;
      random_job(q, urand(SLOTS_PER_DOMAIN), desc, 6, 12, 2);
      isize = desc.idx64 ? 8 : 4;
      osize = desc.off64 ? 8 : 4;
      pick = urand(100);
      if (pick < 2 && desc.num_indices > 0)
        inject_read_error((48'(desc.index_addr) + 48'(isize * urand(desc.num_indices))) & ~48'd63, 64,
                          urand(2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
      else if (pick < 4)
        inject_read_error((48'(desc.offset_addr) + 48'(osize * urand(desc.num_bags + 1))) & ~48'd63, 64,
                          AXI_RESP_SLVERR);
      else if (pick < 5 && desc.mode == MODE_WSUM && desc.num_indices > 0)
        inject_read_error((48'(desc.weight_addr) + 48'(4 * urand(desc.num_indices))) & ~48'd63, 64,
                          AXI_RESP_DECERR);
      if (write_errors && urand(100) < 3)
        inject_write_error((48'(desc.out_addr) + 48'(urand(out_bytes_of(desc)))) & ~48'd63, 64, AXI_RESP_SLVERR);
      out_lo[desc.cookie] = 48'(desc.out_addr) & ~48'd63;
      out_hi[desc.cookie] = 48'(desc.out_addr) + 48'(out_bytes_of(desc));
    endtask

    // True when the ring has room for one more descriptor
    task ring_room(input int q, output bit room);
      logic [31:0] done;
      read_reg(qreg(q, QREG_CPL_COUNT), done);
      room = q_posted[q] - done < (1 << q_log2[q]) - 1;
    endtask

    // The model runs the jobs the block started, then takes the abort. Records and outputs follow
    // the abort rules, the expected log entries are noted, and the queue is enabled again.
    task finish_abort(input int q);
      logic [31:0] value;
      int unsigned started;
      int unsigned aborted;
      int unsigned code;
      int unsigned bag;
      int unsigned bag_bytes;
      int unsigned num_bags;
      longint unsigned cpl_addr;
      longint unsigned out_addr;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] bag_seen;
      bit any_error;
      int first;
      int last;
      int h;
      log_item_t item;
      read_reg(qreg(q, QREG_HEAD), value);
      started = value;
      if (mem.wr_out_q[q] != 0) $fatal(1, "tb: queue %0d idle after ABORT with %0d writes in flight", q, mem.wr_out_q[q]);
      $display("tb: queue %0d aborted at cycle %0d with %0d of %0d jobs started", q, vif.cycle, started,
               abort_jobs[q].size());

      first = emp_model_history_count();
      void'(emp_model_apb_write(32'(qreg(q, QREG_TAIL)), started, 32'hF, 32'(USER)));
      last = emp_model_history_count();
      void'(emp_model_apb_write(32'(qreg(q, QREG_CTRL)), 32'd1 << QCTRL_ABORT_BIT, 32'hF, 32'(PRIV)));

      check_record_writes(q, episode_wlog[q], started);
      check_abort_records(q, abort_jobs[q], started, aborted);
      aborted_total += aborted;

      // Log entries the block owes for the started jobs
      h = first;
      any_error = 1'b0;
      for (int unsigned i = 0; i < started; i++) begin
        void'(emp_model_job(q, i, cpl_addr, out_addr, bag_bytes, num_bags, code, bag));
        tb_record(q, i, cookie, status, bag_seen);
        if (status[7:0] != CODE_OK) any_error = 1'b1;
        if (status[7:0] == code[7:0]) begin
          item = history_item(h);
        end else begin
          item.info = {20'd0, 4'(q), CODE_ABORTED};
          item.cookie = abort_jobs[q][i].cookie;
          item.detail = '0;
        end
        if (status[7:0] != CODE_OK) begin
          replace_queue.push_back(q);
          replace_at.push_back(first);
          replace_item.push_back(item);
        end
        if (code != CODE_OK) begin
          history_replaced[h] = 1'b1;
          h++;
        end
      end
      if (h != last)
        $fatal(1, "tb: model logged %0d entries for queue %0d, %0d expected", last - first, q, h - first);

      // Registers, then IRQ_STATUS cleared in both
      read_reg(qreg(q, QREG_CPL_COUNT), value);
      if (value != episode_count0[q] + started)
        $fatal(1, "tb: queue %0d CPL_COUNT %0d after the abort, %0d expected", q, value, episode_count0[q] + started);
      read_reg(qreg(q, QREG_CTRL), value);
      if (value != 0) $fatal(1, "tb: queue %0d CTRL %h after the abort", q, value);
      read_reg(qreg(q, QREG_IRQ_STATUS), value);
      if (value[2:0] != {1'b1, any_error, started != 0})
        $fatal(1, "tb: queue %0d IRQ_STATUS %h after the abort (%0d records, errors %0d)", q, value, started, any_error);
      apb_write(qreg(q, QREG_IRQ_STATUS), 32'h7, USER);

      // Posted counts run on from before the episode, as CPL_COUNT does
      reenable_and_run(q, urand(SLOTS_PER_DOMAIN), episode_count0[q] + started, abort_jobs[q]);
      abort_jobs[q].delete();
      episode_state[q] = EPISODE_NONE;
      episodes_done++;
    endtask

    // Starts an episode once the queue has taken every posted job and gone idle
    task start_episode(input int q);
      desc_t desc;
      int unsigned jobs;
      apb_write(qreg(q, QREG_IRQ_STATUS), 32'h7, USER);
      apb_write(qreg(q, QREG_IRQ_ENABLE), 32'h7, USER);
      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      read_reg(qreg(q, QREG_CPL_COUNT), episode_count0[q]);
      q_tail[q] = 0;
      q_posted[q] = episode_count0[q];
      episode_wlog[q] = mem.wlog_id.size();
      save_region(q_cpl[q], 16 << q_log2[q]);
      jobs = urange(1, (1 << q_log2[q]) - 1);
      for (int unsigned j = 0; j < jobs; j++) begin
        stress_job(q, 1'b0, desc);
        save_job(desc);
        abort_jobs[q].push_back(desc);
        post_job(desc, 1'b0);
      end
      ring_doorbell_raw(q);
      abort_at[q] = vif.cycle + (urand(4) == 0 ? urand(300) : urand(40000));
      episode_state[q] = EPISODE_WAITING;
    endtask

    task service_aborts();
      logic [31:0] value;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        case (episode_state[q])
          EPISODE_DRAIN: begin
            read_reg(qreg(q, QREG_HEAD), value);
            if (value == q_tail[q]) begin
              apb_write(qreg(q, QREG_CTRL), 32'd0);
              episode_state[q] = EPISODE_DISABLE;
            end
          end
          EPISODE_DISABLE: begin
            read_reg(qreg(q, QREG_STATUS), value);
            if (value == 0) start_episode(q);
          end
          EPISODE_WAITING:
            if (vif.cycle >= abort_at[q]) begin
              apb_write_raw(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
              abort_at[q] = vif.cycle;
              episode_state[q] = EPISODE_ABORTING;
            end
          EPISODE_ABORTING: begin
            read_reg(qreg(q, QREG_STATUS), value);
            if (value == 0) finish_abort(q);
            else if (vif.cycle - abort_at[q] > 200000)
              $fatal(1, "tb: queue %0d STATUS %h 200,000 cycles after ABORT", q, value);
          end
          default: ;
        endcase
      end
    endtask

    // Per queue, the popped entries against the model history, aborted jobs as noted
    task compare_logs();
      log_item_t expected [$];
      log_item_t item;
      log_item_t seen;
      int total;
      bit detail_ok;
      total = emp_model_history_count();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        expected.delete();
        for (int i = 0; i <= total; i++) begin
          foreach (replace_at[k])
            if (replace_queue[k] == q && replace_at[k] == i) expected.push_back(replace_item[k]);
          if (i == total || history_replaced.exists(i)) continue;
          item = history_item(i);
          if (item.info[11:8] == q[3:0]) expected.push_back(item);
        end
        if (seen_log[q].size() != expected.size()) begin
          for (int k = 0; k < seen_log[q].size() || k < expected.size(); k++)
            $display("tb: queue %0d log entry %0d: %h %h %h, expected %h %h %h", q, k,
                     k < seen_log[q].size() ? seen_log[q][k].info : 32'hx, k < seen_log[q].size() ? seen_log[q][k].cookie : 64'hx,
                     k < seen_log[q].size() ? seen_log[q][k].detail : 64'hx, k < expected.size() ? expected[k].info : 32'hx,
                     k < expected.size() ? expected[k].cookie : 64'hx, k < expected.size() ? expected[k].detail : 64'hx);
          $fatal(1, "tb: queue %0d logged %0d entries, %0d expected", q, seen_log[q].size(), expected.size());
        end
        foreach (expected[k]) begin
          seen = seen_log[q][k];

          // A job's WRITE_ERR may name any of its bursts that got an error response
          detail_ok = seen.detail == expected[k].detail;
          if (!detail_ok && seen.info[7:0] == CODE_WRITE_ERR && out_lo.exists(seen.cookie))
            for (int i = 0; i < mem.wlog_id.size(); i++)
              if (mem.wlog_id[i] == 6'(q) && mem.wlog_resp[i] != AXI_RESP_OKAY && 64'(mem.wlog_addr[i]) == seen.detail &&
                  mem.wlog_addr[i] >= out_lo[seen.cookie] && mem.wlog_addr[i] < out_hi[seen.cookie])
                detail_ok = 1'b1;
          if (seen.info != expected[k].info || seen.cookie != expected[k].cookie || !detail_ok)
            $fatal(1, "tb: log entry %0d of queue %0d is %h %h %h, expected %h %h %h", k, q, seen.info, seen.cookie,
                   seen.detail, expected[k].info, expected[k].cookie, expected[k].detail);
        end
      end
    endtask

    // Waits for every queue to finish what the model ran, draining the log meanwhile
    task wait_idle_draining();
      logic [31:0] status;
      logic [31:0] count;
      bit busy;
      for (int waits = 0; ; waits++) begin
        busy = 1'b0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (!q_used[q]) continue;
          read_reg(qreg(q, QREG_STATUS), status);
          read_reg(qreg(q, QREG_CPL_COUNT), count);
          if (status[QSTATUS_BUSY_BIT] || count != emp_model_apb_read(32'(qreg(q, QREG_CPL_COUNT)))) busy = 1'b1;
        end
        drain_log();
        if (!busy) break;
        if (waits % 200 == 199) begin
          $write("tb: cycle %0d, busy queues with records written:", vif.cycle);
          for (int q = 0; q < NUM_QUEUES; q++) begin
            read_reg(qreg(q, QREG_STATUS), status);
            read_reg(qreg(q, QREG_CPL_COUNT), count);
            if (status[QSTATUS_BUSY_BIT]) $write(" %0d (%0d of %0d)", q, count, emp_model_apb_read(32'(qreg(q, QREG_CPL_COUNT))));
          end
          $display("");
        end
        if (waits > IDLE_TIMEOUT / 500) $fatal(1, "tb: queues still busy %0d cycles after the last job", IDLE_TIMEOUT);
        wait_cycles(500);
      end
    endtask

    task test_stress_long();
      localparam int ROUNDS = 320;
      localparam int EPISODE_ROUNDS = 50;
      desc_t desc;
      int d;
      int q;
      int picked;
      bit room;
      bit pending;
      logic [47:0] bad;
      int unsigned posted;
      int unsigned wait_gap;
      logic [31:0] head;
      logic [31:0] value;
      logic [95:0] last_seen [NUM_QUEUES];
      bit moved;
      longint unsigned last_progress;
      int unsigned weight [NUM_DOMAINS];
      int unsigned tag_max [NUM_DOMAINS];
      int unsigned line_max [NUM_DOMAINS];
      int unsigned tag_rsv [NUM_DOMAINS];
      int unsigned line_rsv [NUM_DOMAINS];
      int slow_rows;
      longint unsigned rounds_end;
      longint unsigned idle_end;
      int unsigned rounds_beats;
      mem.write_log = 1'b1;
      aborted_total = 0;
      episodes_done = 0;

      // Domains with random weights, quotas and way masks
      for (d = 0; d < NUM_DOMAINS; d++) begin
        weight[d] = urange(1, 8);
        setup_domain(d, weight[d]);
        tag_max[d] = urange(33, 256);
        apb_write(dreg(d, DREG_TAG_MAX), tag_max[d]);
        line_max[d] = urange(33, 512);
        apb_write(dreg(d, DREG_LINE_MAX), line_max[d]);
        tag_rsv[d] = urand(28);
        apb_write(dreg(d, DREG_TAG_RSV), tag_rsv[d]);
        line_rsv[d] = urand(60);
        apb_write(dreg(d, DREG_LINE_RSV), line_rsv[d]);
        apb_write(dreg(d, DREG_WAY_MASK), urand(5) == 0 ? 0 : urange(1, 15));
        for (int s = 0; s < SLOTS_PER_DOMAIN; s++) stress_slot(d, s);
      end

      // Domains 6 and 7 share a cacheable table, and some of its lines fail only for domain 6
      setup_slot(6, 0, slots[6][0].rows, slots[6][0].stride, slots[6][0].dim, FMT_FP32, 1'b1, 1'b0, '0, 1'b1);
      setup_slot(7, 0, slots[6][0].rows, slots[6][0].stride, slots[6][0].dim, FMT_FP32, 1'b0, 1'b0,
                 slots[6][0].base, 1'b1);
      for (int i = 0; i < 2; i++)
        inject_read_error(row_addr(6, 0, urand(slots[6][0].rows)) & ~48'd63, 64, AXI_RESP_SLVERR, 6);

      // Domain 7 installs nothing. A line it installed would serve domain 6 without the error that
      // memory gives domain 6 alone, and when that happens depends on timing the model does not have.
      apb_write(dreg(7, DREG_WAY_MASK), 32'd0);

      // One failing line in a row of half the domains, and slow tables in domain 3
      for (d = 0; d < NUM_DOMAINS; d += 2) begin
        int s;
        s = urand(SLOTS_PER_DOMAIN);
        bad = row_addr(d, s, urand(slots[d][s].rows)) +
              48'(64 * urand(row_bytes(slots[d][s].fmt, slots[d][s].dim) / 64 + 1));
        inject_read_error(bad & ~48'd63, 64, urand(2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
      end
      mem.add_latency_region(table_base(3, 0), 49'(TABLE_DOMAIN_SPAN), 300, 2000);
      slow_rows = mem.watch_reads(table_base(3, 0), 49'(TABLE_DOMAIN_SPAN));

      // Two queues per domain. Queue 1 gets descriptor read errors and failed record writes and
      // is never aborted. Rings in window 1 stay below the outputs placed there.
      for (q = 0; q < NUM_QUEUES; q++)
        setup_queue(q, q / 2, q == 1 ? 10 : urange(3, 6), urand(2), q < 8 && urand(6) == 0);

      for (int round = 0; round < ROUNDS; round++) begin
        // Two or three abort episodes now and then
        if (round % EPISODE_ROUNDS == 0 && round + EPISODE_ROUNDS < ROUNDS) begin
          picked = 0;
          for (int tries = 0; tries < 100 && picked < int'(urange(2, 3)); tries++) begin
            q = urand(NUM_QUEUES);
            if (q == 1 || episode_state[q] != EPISODE_NONE) continue;
            episode_state[q] = EPISODE_DRAIN;
            picked++;
          end
        end

        // New jobs on the other queues
        for (q = 0; q < NUM_QUEUES; q++) begin
          if (episode_state[q] != EPISODE_NONE) continue;
          posted = urand(3);
          for (int unsigned j = 0; j < posted; j++) begin
            ring_room(q, room);
            if (!room) break;
            stress_job(q, 1'b1, desc);
            if (q == 1 && urand(100) < 3) inject_read_error(q_ring[1] + 48'(64 * q_tail[1]), 64, AXI_RESP_SLVERR);

            // A failing record line takes the four records it holds, so it is set before the first
            if (q == 1 && q_tail[1] % 4 == 0 && urand(100) < 5)
              inject_write_error(q_cpl[1] + 48'(16 * q_tail[1]), 64, AXI_RESP_SLVERR);
            post_job(desc);
          end
        end

        if (urand(10) == 0) apb_write(REG_CACHE_INVAL, $urandom);
        service_aborts();
        drain_log();

        // A busy round can bring more error completions than the log holds, so it is drained
        // every 250 cycles while the round waits
        wait_gap = urange(100, 2000);
        while (wait_gap > 0) begin
          wait_cycles(wait_gap < 250 ? wait_gap : 250);
          wait_gap -= wait_gap < 250 ? wait_gap : 250;
          drain_log();
        end
        service_aborts();
        if (round % 50 == 49)
          $display("tb: round %0d at cycle %0d, %0d jobs built, %0d abort episodes done", round + 1, vif.cycle,
                   job_serial, episodes_done);
      end

      rounds_end = vif.cycle;
      rounds_beats = mem.ar_watch_beats[slow_rows];

      // Every episode over, every queue idle, then the logs. An episode starts only once its queue
      // has run its whole ring, which can take over 300,000 cycles in the slow domain 3, so the wait
      // fails only after 200,000 cycles in which no episode queue took or completed a job.
      last_progress = vif.cycle;
      forever begin
        pending = 1'b0;
        moved = 1'b0;
        for (q = 0; q < NUM_QUEUES; q++) begin
          if (episode_state[q] == EPISODE_NONE) continue;
          pending = 1'b1;
          read_reg(qreg(q, QREG_HEAD), head);
          read_reg(qreg(q, QREG_CPL_COUNT), value);
          if ({episode_state[q], head, value} !== last_seen[q]) moved = 1'b1;
          last_seen[q] = {episode_state[q], head, value};
        end
        if (!pending) break;
        if (moved) begin
          last_progress = vif.cycle;
        end else if (vif.cycle - last_progress > 200000) begin
          $fatal(1, "tb: an abort episode made no progress for 200,000 cycles");
        end
        wait_cycles(200);
        service_aborts();
        drain_log();
      end
      wait_idle_draining();
      idle_end = vif.cycle;
      compare_logs();
      while (emp_model_log_count() > 0)
        void'(emp_model_apb_write(32'(REG_LOG_CTRL), 32'd1 << LOG_CTRL_POP_BIT, 32'hF, 32'(USER)));
      void'(emp_model_apb_write(32'(REG_LOG_CTRL), 32'd1 << LOG_CTRL_CLEAR_BIT, 32'hF, 32'(USER)));
      check_all();
      $display("stress_long: %0d jobs in %0d cycles, %0d log entries, %0d abort episodes with %0d jobs aborted, %0d read error beats",
               job_serial, vif.cycle, emp_model_history_count(), episodes_done, aborted_total, mem.rd_error_beats);

      // Read figures per domain, then the slow tables of domain 3 while the rounds ran and after
      for (d = 0; d < NUM_DOMAINS; d++)
        $display("stress_long: domain %0d weight %0d tags %0d to %0d lines %0d to %0d, %0d R beats, %.4f a cycle",
                 d, weight[d], tag_rsv[d], tag_max[d], line_rsv[d], line_max[d], mem.r_beats_dom[d],
                 real'(mem.r_beats_dom[d]) / real'(vif.cycle));
      for (int s = 0; s < SLOTS_PER_DOMAIN; s++)
        $display("stress_long: domain 3 slot %0d rows %0d stride %0d dim %0d format %0d cacheable %0d",
                 s, slots[3][s].rows, slots[3][s].stride, slots[3][s].dim, slots[3][s].fmt,
                 sh(sreg(3, s, SREG_CFG)) >> SLOT_CFG_CACHE_BIT & 1);
      $display("stress_long: domain 3 way mask %h, slow table beats %0d in %0d cycles of rounds (%.4f a cycle), %0d in %0d cycles after (%.4f a cycle)",
               sh(dreg(3, DREG_WAY_MASK)), rounds_beats, rounds_end, real'(rounds_beats) / real'(rounds_end),
               mem.ar_watch_beats[slow_rows] - rounds_beats, idle_end - rounds_end,
               real'(mem.ar_watch_beats[slow_rows] - rounds_beats) / real'(idle_end - rounds_end));
    endtask
