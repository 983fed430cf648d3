// Where an abort stops a queue's reads, and how each started job ends, included in the environment class

    // Edges after the ABORT write's completing edge at which a read of the aborted queue may still
    // be handshaken on AR. Issue stops at edge 3, but a row issued by then first has its lines
    // taken by the reorder buffer, one per cycle, behind at most one other row, so with 33-line
    // rows its AR can come about 75 cycles later. The specification gives no figure at AR, so 80
    // is our own bound, and the bound checker of emp_top checks edge 3 at the grant.
    localparam int ABORT_STOP_CYCLES = 80;

    // Most cycles from the queue's last read beat to ABORT_DONE. The specification gives no figure.
    // This one covers the last output and record writes with their responses, which can wait
    // behind other queues' writes under write backpressure.
    localparam int ABORT_DONE_CYCLES = 1000;

    // Cycles watched for stray reads after ABORT_DONE
    localparam int ABORT_QUIET_CYCLES = 1000;

    localparam int STOP_BOUNDS = 0;
    localparam int STOP_GRADIENT = 1;
    localparam int STOP_ROW = 2;

    // Reads of the aborted queue's jobs in position order, ranked as the faults of their reads
    // are: at position 0 of a bag its bounds from the offsets array, then an update job's gradient,
    // then each row. Row and gradient reads are known by the address they start at, which is
    // unique in a round, so one AR marks one of them. Bounds are known by the lines of offsets[b]
    // and offsets[b + 1] (stop_line and stop_line_next).
    int unsigned stop_read_kind [$];
    int unsigned stop_read_job [$];
    int unsigned stop_read_bag [$];
    int unsigned stop_read_entry [$];
    logic [47:0] stop_read_addr [$];
    logic [47:0] stop_line [$];
    logic [47:0] stop_line_next [$];
    int          stop_read_of [logic [47:0]];
    int unsigned row_deck [$];
    int unsigned stop_errors = 0;

    function void stop_error(input string what);
      stop_errors++;
      $display("tb: abort stop: %s", what);
    endfunction

    function void stop_reads_clear();
      stop_read_kind.delete();
      stop_read_job.delete();
      stop_read_bag.delete();
      stop_read_entry.delete();
      stop_read_addr.delete();
      stop_line.delete();
      stop_line_next.delete();
      stop_read_of.delete();
    endfunction

    function void stop_read_add(input int unsigned kind, input int unsigned job, input int unsigned bag,
                                input int unsigned entry, input logic [47:0] addr, input logic [47:0] line = '0,
                                input logic [47:0] line_next = '0);
      if (kind != STOP_BOUNDS) begin
        if (stop_read_of.exists(addr)) $fatal(1, "tb: two reads of the aborted queue start at %h", addr);
        stop_read_of[addr] = stop_read_kind.size();
      end
      stop_read_kind.push_back(kind);
      stop_read_job.push_back(job);
      stop_read_bag.push_back(bag);
      stop_read_entry.push_back(entry);
      stop_read_addr.push_back(addr);
      stop_line.push_back(line & ~48'd63);
      stop_line_next.push_back(line_next & ~48'd63);
    endfunction

    // Bounds of bag b of a job whose offsets start at offsets[0] = 0
    function void stop_bounds_add(input desc_t desc, input int unsigned job, input int unsigned b,
                                  input int unsigned entry);
      logic [47:0] lo;
      lo = 48'(desc.offset_addr) + 48'(b * (desc.off64 ? 8 : 4));
      stop_read_add(STOP_BOUNDS, job, b, entry, '0, lo, lo + (desc.off64 ? 48'd8 : 48'd4));
    endfunction

    // Row indices 0 to rows - 1 in random order, dealt without repeats
    function void shuffle_rows(input int unsigned rows);
      int unsigned pick;
      int unsigned held;
      row_deck.delete();
      for (int unsigned r = 0; r < rows; r++) row_deck.push_back(r);
      for (int unsigned i = rows - 1; i > 0; i--) begin
        pick = urand(i + 1);
        held = row_deck[i];
        row_deck[i] = row_deck[pick];
        row_deck[pick] = held;
      end
    endfunction

    // Job building

    // A gather whose first and last bags hold rows, with every index in bounds and dealt from the
    // deck. The index and weight lines of a position need no entry, because its row read cannot go
    // out before them.
    task stop_gather(input int q, input int slot, input int unsigned job, input int unsigned lens[$],
                     input bit random_fields, output desc_t desc);
      longint rows[$];
      int unsigned entry;
      int d;
      d = q_domain[q];
      foreach (lens[b]) for (int unsigned p = 0; p < lens[b]; p++) rows.push_back(row_deck.pop_front());
      if (random_fields) build_job(q, slot, urand(4), urand(2), urand(2), urand(2), lens, rows, desc);
      else build_job(q, slot, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      save_job(desc);
      entry = 0;
      foreach (lens[b]) begin
        stop_bounds_add(desc, job, b, entry);
        for (int unsigned p = 0; p < lens[b]; p++) begin
          stop_read_add(STOP_ROW, job, b, entry, row_addr(d, slot, rows[entry]));
          entry++;
        end
      end
    endtask

    // SGD over non-empty bags of dealt rows. The gradients are moved to a line-aligned array so
    // that each bag's gradient read starts at its own line.
    task stop_update(input int q, input int slot, input int unsigned job, input int unsigned lens[$],
                     output desc_t desc);
      longint rows[$];
      int unsigned entry;
      int unsigned dim;
      int d;
      d = q_domain[q];
      dim = slots[d][slot].dim;
      foreach (lens[b]) for (int unsigned p = 0; p < lens[b]; p++) rows.push_back(row_deck.pop_front());
      build_update(q, slot, MODE_SUM, 1'b0, lens, rows, 32'h3C23_D70A, 32'd0, GRAD_RANDOM, desc);
      desc.out_addr = 64'(alloc(d, lens.size() * dim * 4, 64, 1'b0));
      write_gradients(desc, GRAD_RANDOM);
      entry = 0;
      foreach (lens[b]) begin
        stop_bounds_add(desc, job, b, entry);
        stop_read_add(STOP_GRADIENT, job, b, entry, 48'(desc.out_addr) + 48'(4 * b * dim));
        for (int unsigned p = 0; p < lens[b]; p++) begin
          stop_read_add(STOP_ROW, job, b, entry, row_addr(d, slot, rows[entry]));
          entry++;
        end
      end
    endtask

    // Round steps

    // Edge of the first AR of a known row read of domain d from log entry from on
    task wait_first_row(input int d, input int from, output longint unsigned at);
      int i;
      i = from;
      for (int waits = 0; ; waits++) begin
        for (; i < mem.elog_ar_edge.size(); i++) begin
          if (int'(mem.elog_ar_id[i][AXI_ID_W-1:AXI_SUB_W]) == d && stop_read_of.exists(mem.elog_ar_addr[i]) &&
              stop_read_kind[stop_read_of[mem.elog_ar_addr[i]]] == STOP_ROW) begin
            at = mem.elog_ar_edge[i];
            return;
          end
        end
        if (waits > 100000) $fatal(1, "tb: no row read of domain %0d to abort after", d);
        @(posedge vif.clk);
      end
    endtask

    // ABORT completing offset edges after edge at, or at once when that has passed. Returns the
    // completing edge.
    task write_abort_at(input int q, input longint unsigned at, input int offset, output longint unsigned abort_edge);
      while (vif.cycle + 2 < at + longint'(offset)) @(posedge vif.clk);
      apb_write_raw(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ABORT_BIT);
      abort_edge = mem.apb_write_edge;
    endtask

    // Which known reads went out by the stop. Every AR of the domain after the stop is a fault.
    function void stop_reads_issued(input int d, input int from, input longint unsigned abort_edge, input int round,
                                    ref bit issued[$]);
      bit line_read [logic [41:0]];
      int late;
      int first_held;
      issued.delete();
      foreach (stop_read_kind[i]) issued.push_back(1'b0);
      late = 0;
      for (int i = from; i < mem.elog_ar_edge.size(); i++) begin
        if (int'(mem.elog_ar_id[i][AXI_ID_W-1:AXI_SUB_W]) != d) continue;
        if (mem.elog_ar_edge[i] > abort_edge + ABORT_STOP_CYCLES) begin
          late++;
          if (late <= mem.print_limit)
            stop_error($sformatf("round %0d AR id %0d addr %h of %0d beats %0d cycles after the ABORT write%s", round,
                                 mem.elog_ar_id[i], mem.elog_ar_addr[i], mem.elog_ar_beats[i],
                                 mem.elog_ar_edge[i] - abort_edge,
                                 stop_read_of.exists(mem.elog_ar_addr[i]) ?
                                 $sformatf(" (job %0d bag %0d)", stop_read_job[stop_read_of[mem.elog_ar_addr[i]]],
                                           stop_read_bag[stop_read_of[mem.elog_ar_addr[i]]]) : ""));
          else stop_errors++;
          continue;
        end
        if (stop_read_of.exists(mem.elog_ar_addr[i])) issued[stop_read_of[mem.elog_ar_addr[i]]] = 1'b1;
        for (int unsigned k = 0; k < mem.elog_ar_beats[i]; k++) line_read[mem.elog_ar_addr[i][47:6] + 42'(k)] = 1'b1;
      end
      foreach (stop_read_kind[i])
        if (stop_read_kind[i] == STOP_BOUNDS)
          issued[i] = line_read.exists(stop_line[i][47:6]) && line_read.exists(stop_line_next[i][47:6]);

      // The outcome rules do not need rows to go out in order, but a gap is worth a note
      first_held = -1;
      foreach (issued[i]) begin
        if (stop_read_kind[i] == STOP_BOUNDS) continue;
        if (!issued[i] && first_held < 0) first_held = i;
        if (issued[i] && first_held >= 0) begin
          $display("tb: round %0d note: read of job %0d bag %0d went out while job %0d bag %0d was held", round,
                   stop_read_job[i], stop_read_bag[i], stop_read_job[first_held], stop_read_bag[first_held]);
          break;
        end
      end
    endfunction

    // A job stops at its first read that did not go out, or runs to its end when there is none.
    // Which empty bags between the last row read that went out and that read were passed on is
    // free, so the stop bag may be as low as first_bag.
    function bit stop_point(input int unsigned job, ref bit issued[$], output int unsigned bag,
                            output int unsigned entry, output int unsigned out_count, output int unsigned total,
                            output int unsigned first_bag);
      bit held;
      held = 1'b0;
      bag = 0;
      entry = 0;
      out_count = 0;
      total = 0;
      first_bag = 0;
      foreach (stop_read_job[i]) begin
        if (stop_read_job[i] != job) continue;
        if (stop_read_kind[i] != STOP_BOUNDS) begin
          total++;
          if (issued[i]) out_count++;
          if (issued[i] && !held) first_bag = stop_read_bag[i] + 1;
        end
        if (!issued[i] && !held) begin
          held = 1'b1;
          bag = stop_read_bag[i];
          entry = stop_read_entry[i];
        end
      end
      if (first_bag > bag) first_bag = bag;
      return held;
    endfunction

    // ABORT_DONE, nothing of the queue in flight, and the time from its last read beat
    task wait_stop_done(input int q, input longint unsigned abort_edge, input int round,
                        output longint unsigned done_edge);
      longint unsigned from;
      int d;
      d = q_domain[q];
      for (int waits = 0; !vif.irq[q]; waits++) begin
        if (waits > 200000) $fatal(1, "tb: round %0d, queue %0d has no ABORT_DONE", round, q);
        @(negedge vif.clk);
      end

      // The edge monitor stamps the rise at the next edge
      @(negedge vif.clk);
      done_edge = mem.irq_rise_edge[q];
      if (done_edge <= abort_edge) $fatal(1, "tb: round %0d, no rise of irq[%0d] after the ABORT write", round, q);
      if (mem.rd_out_dom[d] != 0 || mem.wr_out_q[q] != 0)
        stop_error($sformatf("round %0d ABORT_DONE with %0d reads of domain %0d and %0d writes of queue %0d in flight",
                             round, mem.rd_out_dom[d], d, mem.wr_out_q[q], q));
      from = mem.last_r_edge[d] > abort_edge ? mem.last_r_edge[d] : abort_edge;
      $display("tb: round %0d ABORT_DONE %0d cycles after the ABORT write and %0d after the queue's last read beat",
               round, done_edge - abort_edge, done_edge - from);
      if (done_edge - from > ABORT_DONE_CYCLES)
        stop_error($sformatf("round %0d ABORT_DONE %0d cycles after the queue's last read beat, more than %0d", round,
                             done_edge - from, ABORT_DONE_CYCLES));
    endtask

    // Records and outputs of the aborted queue's gathers against the stop the AR log shows
    task check_stop_gathers(input int q, input desc_t jobs[$], input int unsigned started, ref bit issued[$],
                            input int round, output int unsigned aborted);
      longint unsigned cpl_addr;
      longint unsigned out_addr;
      int unsigned bag_bytes;
      int unsigned num_bags;
      int unsigned code;
      int unsigned bag;
      int unsigned stop_bag;
      int unsigned stop_entry;
      int unsigned first_bag;
      int unsigned out_count;
      int unsigned total;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] seen_bag;
      logic [63:0] m_cookie;
      logic [31:0] m_status;
      logic [31:0] m_bag;
      logic [63:0] e_cookie;
      logic [31:0] e_status;
      logic [31:0] e_bag;
      logic [47:0] out;
      bit held;
      int errors;
      aborted = 0;
      foreach (jobs[i]) begin
        out = 48'(jobs[i].out_addr);
        errors = expect_bytes("guard", out - GUARD_BYTES, GUARD_BYTES, 1'b0);
        errors += expect_bytes("guard", out + 48'(out_bytes_of(jobs[i])), GUARD_BYTES, 1'b0);
        held = stop_point(i, issued, stop_bag, stop_entry, out_count, total, first_bag);
        if (i >= started) begin
          if (out_count != 0)
            stop_error($sformatf("round %0d job %0d never started, but %0d of its row reads went out", round, i,
                                 out_count));
          errors += expect_bytes($sformatf("record %0d", i), q_cpl[q] + 48'(16 * i), 16, 1'b0);
          errors += expect_bytes($sformatf("output of job %0d", i), out, out_bytes_of(jobs[i]), 1'b0);
          if (errors != 0)
            stop_error($sformatf("round %0d job %0d never started, but %0d bytes changed", round, i, errors));
          continue;
        end
        if (emp_model_job(q, i, cpl_addr, out_addr, bag_bytes, num_bags, code, bag) == 0)
          $fatal(1, "tb: model has no job %0d of queue %0d", i, q);
        tb_record(q, i, cookie, status, seen_bag);
        model_record(q, i, m_cookie, m_status, m_bag);
        if (held) begin
          e_cookie = jobs[i].cookie;
          e_status = {m_status[31], 23'd0, CODE_ABORTED};
          e_bag = seen_bag >= first_bag && seen_bag <= stop_bag ? seen_bag : stop_bag;
        end else begin
          e_cookie = m_cookie;
          e_status = m_status;
          e_bag = m_bag;
        end
        if (status[7:0] == CODE_ABORTED) aborted++;
        $display("tb: round %0d job %0d: %0d of %0d row reads out by the stop, expected code %h BAG %0d to %0d, seen code %h BAG %0d",
                 round, i, out_count, total, e_status[7:0], held ? first_bag : e_bag, e_bag, status[7:0], seen_bag);
        if (cookie !== e_cookie || status !== e_status || seen_bag !== e_bag)
          stop_error($sformatf("round %0d job %0d record %h %h %h, expected %h %h %h", round, i, cookie, status,
                               seen_bag, e_cookie, e_status, e_bag));
        errors += expect_bytes($sformatf("output of job %0d", i), out, 64'(e_bag) * bag_bytes, 1'b1);
        errors += expect_bytes($sformatf("output of job %0d", i), out + 48'(e_bag * bag_bytes),
                               64'(num_bags - e_bag) * bag_bytes, 1'b0);
        if (errors != 0)
          stop_error($sformatf("round %0d job %0d: %0d output bytes differ from bags below %0d written and the rest untouched",
                               round, i, errors, e_bag));
      end
    endtask

    // Records and rows of the aborted queue's update jobs. The model ran each job up to the stop
    // the AR log shows, so its rows and records are the expected ones.
    task check_stop_updates(input int q, input desc_t jobs[$], input int unsigned started, ref bit issued[$],
                            input int round, output int unsigned aborted);
      int unsigned stop_bag;
      int unsigned stop_entry;
      int unsigned first_bag;
      int unsigned out_count;
      int unsigned total;
      int unsigned bytes;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] entry;
      logic [63:0] m_cookie;
      logic [31:0] m_status;
      logic [31:0] m_entry;
      bit held;
      int errors;
      aborted = 0;
      foreach (jobs[i]) begin
        held = stop_point(i, issued, stop_bag, stop_entry, out_count, total, first_bag);
        if (i >= started) begin
          if (out_count != 0)
            stop_error($sformatf("round %0d job %0d never started, but %0d of its reads went out", round, i,
                                 out_count));
          if (expect_bytes($sformatf("record %0d", i), q_cpl[q] + 48'(16 * i), 16, 1'b0) != 0)
            stop_error($sformatf("round %0d job %0d never started, but has a record", round, i));
          continue;
        end
        tb_record(q, i, cookie, status, entry);
        model_record(q, i, m_cookie, m_status, m_entry);
        if (held && (m_status[7:0] != CODE_ABORTED || m_entry != stop_entry))
          $fatal(1, "tb: model stopped job %0d with code %h ENTRY %0d, not ABORTED at %0d", i, m_status[7:0], m_entry,
                 stop_entry);
        if (status[7:0] == CODE_ABORTED) aborted++;
        $display("tb: round %0d update job %0d: %0d of %0d reads out by the stop, expected code %h ENTRY %0d, seen code %h ENTRY %0d",
                 round, i, out_count, total, m_status[7:0], m_entry, status[7:0], entry);
        if (cookie !== m_cookie || status !== m_status || entry !== m_entry)
          stop_error($sformatf("round %0d update job %0d record %h %h %h, expected %h %h %h", round, i, cookie, status,
                               entry, m_cookie, m_status, m_entry));
        bytes = row_bytes(slots[q_domain[q]][jobs[i].slot].fmt, slots[q_domain[q]][jobs[i].slot].dim);
        errors = 0;
        foreach (stop_read_kind[k])
          if (stop_read_job[k] == i && stop_read_kind[k] == STOP_ROW)
            errors += expect_bytes($sformatf("row of entry %0d", stop_read_entry[k]), stop_read_addr[k], bytes, 1'b1);
        if (errors != 0)
          stop_error($sformatf("round %0d update job %0d: %0d row bytes differ from rows below entry %0d updated and the rest untouched",
                               round, i, errors, m_entry));
      end
    endtask

    // A round on queue q, which is idle and enabled. It is enabled afresh, so that its ring starts
    // at slot 0 as the records check expects.
    task stop_round_begin(input int q, output logic [31:0] count0, output int log_start, output int elog_start);
      apb_write(qreg(q, QREG_CTRL), 32'd0);
      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      apb_write(qreg(q, QREG_IRQ_STATUS), 32'h7, USER);
      read_reg(qreg(q, QREG_CPL_COUNT), count0);
      q_tail[q] = 0;
      q_posted[q] = count0;
      log_start = mem.wlog_id.size();
      elog_start = mem.elog_ar_edge.size();
      save_region(q_cpl[q], 16 << q_log2[q]);
      stop_reads_clear();
    endtask

    // Everything after the ABORT write: the stop rules, then the model runs the started jobs (an
    // update job up to its stop), takes what the abort left, and the queue is enabled again
    task stop_round_end(input int q, input desc_t jobs[$], input logic [31:0] count0, input int log_start,
                        input int elog_start, input longint unsigned abort_edge, input int round, input bit update);
      longint unsigned done_edge;
      logic [31:0] value;
      int unsigned started;
      int unsigned aborted;
      int unsigned stop_bag;
      int unsigned stop_entry;
      int unsigned first_bag;
      int unsigned out_count;
      int unsigned total;
      int unsigned errors_before;
      bit issued[$];
      int d;
      d = q_domain[q];
      errors_before = stop_errors;
      wait_stop_done(q, abort_edge, round, done_edge);
      read_reg(qreg(q, QREG_HEAD), value);
      started = value;
      wait_cycles(ABORT_QUIET_CYCLES);
      stop_reads_issued(d, elog_start, abort_edge, round, issued);

      for (int unsigned i = 0; i < started; i++) begin
        if (update && stop_point(i, issued, stop_bag, stop_entry, out_count, total, first_bag))
          emp_model_set_abort_entry(q, longint'(stop_entry));
        void'(emp_model_apb_write(32'(qreg(q, QREG_TAIL)), i + 1, 32'hF, 32'(USER)));
      end
      void'(emp_model_apb_write(32'(qreg(q, QREG_CTRL)), 32'd1 << QCTRL_ABORT_BIT, 32'hF, 32'(PRIV)));
      void'(emp_model_apb_write(32'(qreg(q, QREG_TAIL)), q_tail[q], 32'hF, 32'(USER)));

      check_record_writes(q, log_start, started);
      if (update) check_stop_updates(q, jobs, started, issued, round, aborted);
      else check_stop_gathers(q, jobs, started, issued, round, aborted);

      // The model stopped each update job itself, so it has the ABORTED log entries too
      if (update) check_log();
      else check_abort_log(q, jobs, started);
      check_abort_registers(q, started, count0, aborted);
      $display("tb: round %0d on queue %0d: %0d of %0d jobs started, %0d aborted, %0d rule faults", round, q, started,
               jobs.size(), aborted, stop_errors - errors_before);

      // The model takes the aborted queue's bytes, so a fault counts once
      if (update) begin
        foreach (stop_read_kind[k])
          if (stop_read_kind[k] == STOP_ROW)
            model_take_region(stop_read_addr[k],
                              row_bytes(slots[d][jobs[0].slot].fmt, slots[d][jobs[0].slot].dim));
      end else begin
        foreach (jobs[j])
          model_take_region(48'(jobs[j].out_addr) - GUARD_BYTES, out_bytes_of(jobs[j]) + 2 * GUARD_BYTES);
      end
      model_take_region(q_cpl[q], 16 << q_log2[q]);
      wait_idle();
      check_memory();

      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      q_tail[q] = 0;
      q_posted[q] = count0 + started;
    endtask

    // Records of queue q from log_start on fill count ring slots from first_slot, in ring order
    function void check_ring_order(input int q, input int log_start, input int unsigned first_slot,
                                   input int unsigned count, input int round);
      logic [47:0] ring_end;
      logic [AXI_STRB_W-1:0] strb;
      int unsigned found;
      int unsigned slot;
      int unsigned offset;
      ring_end = q_cpl[q] + 48'(16 << q_log2[q]);
      found = 0;
      for (int i = log_start; i < mem.wlog_id.size(); i++) begin
        if (mem.wlog_id[i] != 6'(q) || mem.wlog_addr[i] < q_cpl[q] || mem.wlog_addr[i] >= ring_end) continue;
        strb = mem.wlog_strb[mem.wlog_strb_first[i]];
        offset = 0;
        while (offset < AXI_STRB_W && !strb[offset]) offset++;
        slot = int'((mem.wlog_addr[i] + 48'(offset) - q_cpl[q]) >> 4);
        if (slot != (first_slot + found) % (1 << q_log2[q]))
          stop_error($sformatf("round %0d queue %0d record %0d written to ring slot %0d, expected %0d", round, q, found,
                               slot, (first_slot + found) % (1 << q_log2[q])));
        found++;
      end
      if (found != count)
        stop_error($sformatf("round %0d queue %0d wrote %0d records for %0d jobs", round, q, found, count));
    endfunction

    function void stop_verdict(input string name);
      $display("%s: %0d abort stop rule faults", name, stop_errors);
      if (stop_errors != 0) $fatal(1, "tb: %0d abort stop rule faults, listed above", stop_errors);
    endfunction

    // Tests

    // Domain 0 with LINE_MAX 33 runs one job of 8 bags of 4 FP32 rows of two lines. Rows answer
    // 400 cycles after their AR, so 16 rows fill the domain's lines and the rest wait for them.
    // ABORT completes 20 cycles after the job's first row AR, three times.
    task test_abort_slow_rows();
      localparam int ROUNDS = 3;
      localparam int ABORT_AFTER_ROW = 20;
      desc_t jobs[$];
      desc_t desc;
      int unsigned lens[$];
      logic [31:0] count0;
      longint unsigned first_row;
      longint unsigned abort_edge;
      int log_start;
      int elog_start;
      int q;
      q = 0;
      setup_domain(0);
      apb_write(dreg(0, DREG_LINE_MAX), 32'd33);
      setup_slot(0, 0, 512, 128, 32, FMT_FP32);
      setup_queue(q, 0, 3);
      apb_write(qreg(q, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      mem.set_backpressure(1'b0);
      mem.set_latency(20, 60);
      mem.add_latency_region(table_base(0, 0), 49'(512 * 128), 400, 400);
      mem.write_log = 1'b1;
      mem.edge_log = 1'b1;

      for (int round = 0; round < ROUNDS; round++) begin
        stop_round_begin(q, count0, log_start, elog_start);
        shuffle_rows(512);
        lens = '{4, 4, 4, 4, 4, 4, 4, 4};
        jobs.delete();
        stop_gather(q, 0, 0, lens, 1'b0, desc);
        jobs.push_back(desc);
        post_job(desc, 1'b0);
        ring_doorbell_raw(q);

        wait_first_row(0, elog_start, first_row);
        write_abort_at(q, first_row, ABORT_AFTER_ROW, abort_edge);
        $display("tb: round %0d ABORT completes at cycle %0d, %0d cycles after the first row AR", round, abort_edge,
                 abort_edge - first_row);
        stop_round_end(q, jobs, count0, log_start, elog_start, abort_edge, round, 1'b0);
      end
      stop_verdict("abort_slow_rows");
      check_all();
    endtask

    // Random gathers in four queues of four domains with ARREADY always high. Each round one queue
    // is aborted at a random time while the others run jobs the model predicts. Small LINE_MAX
    // values keep rows waiting for lines, and 55 reserved tags a domain keep descriptor and array
    // reads from waiting for a tag.
    task test_abort_random_stop();
      localparam int ROUNDS = 8;
      int queues [4] = '{2, 5, 9, 14};
      int unsigned first_slot [4];
      int unsigned posted [4];
      int log_starts [4];
      desc_t jobs[$];
      desc_t desc;
      int unsigned lens[$];
      int unsigned fmt;
      int unsigned dim;
      int unsigned stride;
      int unsigned num_bags;
      int unsigned num_jobs;
      int unsigned lat_lo;
      int unsigned lat_hi;
      int unsigned wait_for;
      logic [31:0] count0;
      longint unsigned first_row;
      longint unsigned abort_edge;
      int log_start;
      int elog_start;
      int q;
      mem.set_backpressure(1'b1);
      mem.ar_stall_pct = 0;
      for (int d = 0; d < 4; d++) begin
        setup_domain(d, urange(1, 4));
        apb_write(dreg(d, DREG_TAG_RSV), 32'd55);
        apb_write(dreg(d, DREG_LINE_MAX), 32'(urange(33, 48)));

        // Power-of-two strides from 64 bytes, so that no row crosses 4 KB and each is one burst
        for (int s = 0; s < 2; s++) begin
          fmt = urand(4);
          dim = 8 * urange(1, 32);
          stride = 64;
          while (stride < row_bytes(fmt, dim)) stride *= 2;
          setup_slot(d, s, 512, stride, dim, fmt, 1'b1, urand(2));
        end
        setup_queue(queues[d], d, 3);
        apb_write(qreg(queues[d], QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      end
      mem.write_log = 1'b1;
      mem.edge_log = 1'b1;

      for (int round = 0; round < ROUNDS; round++) begin
        q = queues[round % 4];
        lat_lo = urange(20, 150);
        lat_hi = lat_lo + urange(0, 400);
        mem.set_latency(lat_lo, lat_hi);

        // The other queues get jobs the model runs at once
        for (int k = 0; k < 4; k++) begin
          if (k == round % 4) continue;
          first_slot[k] = q_tail[queues[k]];
          log_starts[k] = mem.wlog_id.size();
          posted[k] = urange(2, 4);
          for (int unsigned j = 0; j < posted[k]; j++) begin
            random_job(queues[k], urand(2), desc, 6, 10);
            post_job(desc);
          end
        end

        stop_round_begin(q, count0, log_start, elog_start);
        shuffle_rows(512);
        jobs.delete();
        num_jobs = urange(3, 5);
        for (int unsigned j = 0; j < num_jobs; j++) begin
          num_bags = urange(1, 6);
          lens.delete();
          for (int unsigned b = 0; b < num_bags; b++)
            lens.push_back(b == 0 || b == num_bags - 1 ? urange(1, 8) : urange(0, 8));
          stop_gather(q, urand(2), j, lens, 1'b1, desc);
          jobs.push_back(desc);
          post_job(desc, 1'b0);
        end
        ring_doorbell_raw(q);

        // Round 2 and now and then another before any row read, otherwise at a random time after the first one
        if (round == 2 || urand(6) == 0) begin
          wait_for = urand(80);
          write_abort_at(q, vif.cycle, int'(wait_for), abort_edge);
          $display("tb: round %0d ABORT of queue %0d about %0d cycles after the doorbell, latency %0d to %0d", round, q,
                   wait_for, lat_lo, lat_hi);
        end else begin
          wait_first_row(q_domain[q], elog_start, first_row);
          wait_for = urand(1000);
          write_abort_at(q, first_row, int'(wait_for), abort_edge);
          $display("tb: round %0d ABORT of queue %0d %0d cycles after its first row AR, latency %0d to %0d", round, q,
                   abort_edge - first_row, lat_lo, lat_hi);
        end
        stop_round_end(q, jobs, count0, log_start, elog_start, abort_edge, round, 1'b0);
        for (int k = 0; k < 4; k++)
          if (k != round % 4) check_ring_order(queues[k], log_starts[k], first_slot[k], posted[k], round);
      end
      stop_verdict("abort_random_stop");
      check_all();
    endtask

    // The abort_slow_rows setting on an UPDATE slot under SGD. ABORT completes 20 cycles after the
    // first row AR, then just after the first rows return and free their lines, then at a random
    // time.
    task test_upd_abort_stop();
      localparam int ROUNDS = 3;
      desc_t jobs[$];
      desc_t desc;
      int unsigned lens[$];
      logic [31:0] count0;
      longint unsigned first_row;
      longint unsigned abort_edge;
      int offsets [ROUNDS];
      int log_start;
      int elog_start;
      int q;
      q = 0;
      offsets = '{20, int'(urange(400, 440)), int'(urand(900))};
      setup_domain(0);
      apb_write(dreg(0, DREG_LINE_MAX), 32'd33);
      setup_slot(0, 0, 512, 128, 32, FMT_FP32, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b0);
      setup_queue(q, 0, 3);
      apb_write(qreg(q, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      mem.set_backpressure(1'b0);
      mem.set_latency(20, 60);
      mem.add_latency_region(table_base(0, 0), 49'(512 * 128), 400, 400);
      mem.write_log = 1'b1;
      mem.edge_log = 1'b1;

      for (int round = 0; round < ROUNDS; round++) begin
        stop_round_begin(q, count0, log_start, elog_start);
        shuffle_rows(512);
        lens = '{4, 4, 4, 4, 4, 4, 4, 4};
        jobs.delete();
        stop_update(q, 0, 0, lens, desc);
        jobs.push_back(desc);
        post_job(desc, 1'b0);
        ring_doorbell_raw(q);

        wait_first_row(0, elog_start, first_row);
        write_abort_at(q, first_row, offsets[round], abort_edge);
        $display("tb: round %0d ABORT completes at cycle %0d, %0d cycles after the first row AR", round, abort_edge,
                 abort_edge - first_row);
        stop_round_end(q, jobs, count0, log_start, elog_start, abort_edge, round, 1'b1);
      end
      stop_verdict("upd_abort_stop");
      check_all();
    endtask
