// Aborts of jobs that carry a fault, fail validation or begin with an empty bag, included in the environment class

    localparam int FAULT_OOB = 0;
    localparam int FAULT_OFFSETS = 1;
    localparam int FAULT_ARRAY = 2;
    localparam int FAULT_ROW = 3;
    localparam int FAULT_NONE = 4;
    localparam int FAULT_DESC = 5;

    localparam int SWEEP_EARLY = 0;
    localparam int SWEEP_BEFORE = 1;
    localparam int SWEEP_AT = 2;
    localparam int SWEEP_AFTER = 3;

    localparam int FAULT_ROUND_JOBS = 3;
    localparam int FAULT_MAX_BAGS = 8;

    // What each job of a round carries. Reads of job j before index fault_cut[j] of the read list
    // rank before its fault, and the rest after it.
    int unsigned fault_kind [FAULT_ROUND_JOBS];
    int unsigned fault_bag [FAULT_ROUND_JOBS];
    int unsigned fault_cut [FAULT_ROUND_JOBS];
    int unsigned fault_lens [FAULT_ROUND_JOBS][FAULT_MAX_BAGS];

    // Outcomes over the test
    int unsigned fault_won = 0;
    int unsigned fault_aborted_before = 0;
    int unsigned fault_aborted_at = 0;
    int unsigned desc_started = 0;
    int unsigned empty_aborted = 0;

    function string fault_name(input int unsigned kind);
      case (kind)
        FAULT_OOB: return "INDEX_OOB";
        FAULT_OFFSETS: return "BAD_OFFSETS";
        FAULT_ARRAY: return "ARRAY_READ";
        FAULT_ROW: return "ROW_READ";
        FAULT_DESC: return "descriptor";
        default: return "none";
      endcase
    endfunction

    // Edge of the AR of the known read starting at addr, from log entry from on
    task wait_read_ar(input int d, input int from, input logic [47:0] addr, output longint unsigned at);
      int i;
      i = from;
      for (int waits = 0; ; waits++) begin
        for (; i < mem.elog_ar_edge.size(); i++) begin
          if (int'(mem.elog_ar_id[i][AXI_ID_W-1:AXI_SUB_W]) == d && mem.elog_ar_addr[i] == addr) begin
            at = mem.elog_ar_edge[i];
            return;
          end
        end
        if (waits > 100000) $fatal(1, "tb: no read of %h in domain %0d", addr, d);
        @(posedge vif.clk);
      end
    endtask

    // Six bags of four rows with one fault. Its position is drawn here and its reads are listed
    // in rank order, with the cut after the reads that rank before the fault (for ROW_READ the
    // faulting row's own read).
    task fault_gather(input int q, input int unsigned kind, input int unsigned job, output desc_t desc);
      byte unsigned data[$];
      longint rows[$];
      int unsigned lens[$];
      int unsigned entry;
      int unsigned bad_entry;
      int unsigned isize;
      int unsigned osize;
      logic [47:0] line;
      bit idx64;
      bit off64;
      int d;
      d = q_domain[q];
      line = '0;
      lens = '{4, 4, 4, 4, 4, 4};
      foreach (lens[b]) fault_lens[job][b] = lens[b];
      for (int unsigned i = 0; i < 24; i++) rows.push_back(row_deck.pop_front());
      idx64 = kind == FAULT_ARRAY ? 1'b1 : 1'(urand(2));
      off64 = 1'(urand(2));
      isize = idx64 ? 8 : 4;
      osize = off64 ? 8 : 4;
      bad_entry = kind == FAULT_ARRAY ? urange(16, 23) : 4 * urange(2, 4) + (kind == FAULT_OFFSETS ? 0 : urand(4));
      if (kind == FAULT_OOB) rows[bad_entry] = longint'(slots[d][0].rows) + urand(3);
      build_job(q, 0, MODE_SUM, idx64, off64, 1'(urand(2)), lens, rows, desc);
      save_job(desc);

      case (kind)
        FAULT_OFFSETS: begin
          // offsets[b + 1] one below offsets[b]
          data.delete();
          if (off64) push64(data, 64'(bad_entry - 1));
          else push32(data, 32'(bad_entry - 1));
          mem_write_bytes(48'(desc.offset_addr) + 48'(osize * (bad_entry / 4 + 1)), data);
        end
        FAULT_ARRAY: begin
          // The fault sits at the first position whose index is in the failing line
          line = (48'(desc.index_addr) + 48'(isize * bad_entry)) & ~48'd63;
          while (((48'(desc.index_addr) + 48'(isize * (bad_entry - 1))) & ~48'd63) == line) bad_entry--;
          inject_read_error(line, 64, 2'b10);
        end
        FAULT_ROW: inject_read_error(row_addr(d, 0, rows[bad_entry]), row_bytes(FMT_FP32, slots[d][0].dim), 2'b10);
        default: ;
      endcase
      fault_kind[job] = kind;
      fault_bag[job] = bad_entry / 4;

      entry = 0;
      foreach (lens[b]) begin
        stop_bounds_add(desc, job, b, entry);
        if (kind == FAULT_OFFSETS && entry == bad_entry) begin
          fault_cut[job] = stop_read_kind.size();
          break;
        end
        for (int unsigned p = 0; p < lens[b]; p++) begin
          if (entry == bad_entry && kind != FAULT_ROW) fault_cut[job] = stop_read_kind.size();
          if (!(kind == FAULT_OOB && entry == bad_entry) &&
              !(kind == FAULT_ARRAY && entry >= bad_entry &&
                ((48'(desc.index_addr) + 48'(isize * entry)) & ~48'd63) == line))
            stop_read_add(STOP_ROW, job, b, entry, row_addr(d, 0, rows[entry]));
          if (entry == bad_entry && kind == FAULT_ROW) fault_cut[job] = stop_read_kind.size();
          entry++;
        end
      end
      $display("tb: job %0d has %s at bag %0d entry %0d", job, fault_name(kind), fault_bag[job], bad_entry);
    endtask

    // A job that fails validation in one of four ways. Its rows are listed after the cut so
    // that any read of them is seen.
    task fault_bad_desc(input int q, input int unsigned job, output desc_t desc, output desc_t span);
      longint rows[$];
      int unsigned lens[$];
      int unsigned entry;
      int d;
      d = q_domain[q];
      lens = '{2, 1};
      foreach (lens[b]) fault_lens[job][b] = lens[b];
      for (int unsigned i = 0; i < 3; i++) rows.push_back(row_deck.pop_front());
      build_job(q, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      save_job(desc);
      span = desc;
      case (urand(4))
        0: desc.slot = 2;
        1: desc.out_addr = desc.out_addr + 8;
        2: desc.num_bags = 0;
        default: desc.rsvd0 = 32'd1;
      endcase
      fault_kind[job] = FAULT_DESC;
      fault_bag[job] = 0;
      fault_cut[job] = stop_read_kind.size();
      entry = 0;
      foreach (lens[b])
        for (int unsigned p = 0; p < lens[b]; p++) begin
          stop_read_add(STOP_ROW, job, b, entry, row_addr(d, 0, rows[entry]));
          entry++;
        end
    endtask

    // A gather whose first bag is empty and whose last bag holds rows
    task fault_empty_first(input int q, input int unsigned job, output desc_t desc);
      int unsigned lens[$];
      lens = '{0, urange(1, 4), urange(0, 3), urange(1, 4)};
      foreach (lens[b]) fault_lens[job][b] = lens[b];
      stop_gather(q, 0, job, lens, 1'b1, desc);
      fault_kind[job] = FAULT_NONE;
      fault_bag[job] = lens.size();
      fault_cut[job] = stop_read_kind.size();
    endtask

    // Records and outputs of the aborted queue against the stop the AR log shows and the fault
    // positions of the stimulus. Returns the number of records with a non-zero code.
    task check_fault_round(input int q, input desc_t jobs[$], input desc_t spans[$], input int unsigned started,
                           ref bit issued[$], input int round, output int unsigned nonzero);
      longint unsigned cpl_addr;
      longint unsigned out_addr;
      int unsigned bag_bytes;
      int unsigned num_bags;
      int unsigned code;
      int unsigned bag;
      int unsigned out_count;
      int unsigned written;
      int first_held;
      int last_row_bag;
      int unsigned lo;
      int unsigned hi;
      bit after_out;
      bit allow_model;
      bit allow_abort;
      bit model_seen;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] seen_bag;
      logic [63:0] m_cookie;
      logic [31:0] m_status;
      logic [31:0] m_bag;
      logic [47:0] out;
      string outcome;
      int errors;
      nonzero = 0;
      foreach (jobs[i]) begin
        out = 48'(spans[i].out_addr);
        errors = expect_bytes("guard", out - GUARD_BYTES, GUARD_BYTES, 1'b0);
        errors += expect_bytes("guard", out + 48'(out_bytes_of(spans[i])), GUARD_BYTES, 1'b0);

        // First read before the cut that did not go out, the last row before it, and whether a
        // read after the cut went out
        first_held = -1;
        last_row_bag = -1;
        out_count = 0;
        after_out = 1'b0;
        foreach (stop_read_job[k]) begin
          if (stop_read_job[k] != i) continue;
          if (stop_read_kind[k] != STOP_BOUNDS && issued[k]) out_count++;
          if (k >= int'(fault_cut[i])) begin
            if (issued[k] && stop_read_kind[k] != STOP_BOUNDS) after_out = 1'b1;
            continue;
          end
          if (first_held >= 0) continue;
          if (!issued[k]) first_held = k;
          else if (stop_read_kind[k] == STOP_ROW) last_row_bag = int'(stop_read_bag[k]);
        end

        if (i >= started) begin
          if (out_count != 0)
            stop_error($sformatf("round %0d job %0d never started, but %0d of its row reads went out", round, i,
                                 out_count));
          errors += expect_bytes($sformatf("record %0d", i), q_cpl[q] + 48'(16 * i), 16, 1'b0);
          errors += expect_bytes($sformatf("output of job %0d", i), out, out_bytes_of(spans[i]), 1'b0);
          if (errors != 0)
            stop_error($sformatf("round %0d job %0d never started, but %0d bytes changed", round, i, errors));
          continue;
        end
        if (emp_model_job(q, i, cpl_addr, out_addr, bag_bytes, num_bags, code, bag) == 0)
          $fatal(1, "tb: model has no job %0d of queue %0d", i, q);
        tb_record(q, i, cookie, status, seen_bag);
        model_record(q, i, m_cookie, m_status, m_bag);

        // Allowed ends: the model's record, or ABORTED with BAG from lo to hi. An abort that
        // stopped the job before its fault wins, with BAG anywhere over the empty bags between
        // the last row read that went out and the first read that did not. A fault without a
        // read of its own ranks before an ABORTED at its position only once the block has found
        // it, which is sure only when a later read of the job went out.
        allow_model = 1'b0;
        allow_abort = 1'b0;
        lo = 0;
        hi = 0;
        if (fault_kind[i] == FAULT_DESC) begin
          allow_model = 1'b1;
          desc_started++;
          if (out_count != 0)
            stop_error($sformatf("round %0d job %0d failed validation, but %0d of its row reads went out", round, i,
                                 out_count));
        end else if (first_held >= 0) begin
          allow_abort = 1'b1;
          hi = stop_read_bag[first_held];
          lo = last_row_bag < int'(hi) ? unsigned'(last_row_bag + 1) : hi;
          for (int unsigned b = lo; b < hi; b++)
            if (fault_lens[i][b] != 0) $fatal(1, "tb: bag %0d of job %0d lies in the free range, but holds rows", b, i);
        end else begin
          allow_model = 1'b1;
          if (fault_kind[i] != FAULT_ROW && fault_kind[i] != FAULT_NONE && !after_out) begin
            allow_abort = 1'b1;
            lo = fault_bag[i];
            hi = fault_bag[i];
          end
        end
        if (status[7:0] != CODE_OK) nonzero++;

        model_seen = allow_model && cookie === m_cookie && status === m_status && seen_bag === m_bag;
        if (model_seen) begin
          written = m_bag;
          outcome = status[7:0] == CODE_ABORTED ? "aborted" : (status[7:0] == CODE_OK ? "ok" : "fault");
        end else if (allow_abort && cookie === jobs[i].cookie && status === {m_status[31], 23'd0, CODE_ABORTED} &&
                     seen_bag >= lo && seen_bag <= hi) begin
          written = seen_bag;
          outcome = "aborted";
        end else begin
          written = allow_model ? m_bag : hi;
          outcome = "wrong";
          stop_error($sformatf("round %0d job %0d (%s at bag %0d) record %h %h %h, expected%s%s (%0d of its row reads out by the stop)",
                               round, i, fault_name(fault_kind[i]), fault_bag[i], cookie, status, seen_bag,
                               allow_model ? $sformatf(" %h %h %h", m_cookie, m_status, m_bag) : "",
                               allow_abort ? $sformatf(" ABORTED with BAG %0d to %0d", lo, hi) : "", out_count));
        end
        $display("tb: round %0d job %0d %s at bag %0d, %0d row reads out: %s code %h BAG %0d (%s%s)", round, i,
                 fault_name(fault_kind[i]), fault_bag[i], out_count, outcome, status[7:0], seen_bag,
                 allow_model ? $sformatf("model code %h BAG %0d", m_status[7:0], m_bag) : "",
                 allow_abort ? $sformatf("%sABORTED BAG %0d to %0d", allow_model ? ", or " : "", lo, hi) : "");

        if (fault_kind[i] < FAULT_NONE) begin
          if (outcome == "fault") fault_won++;
          else if (outcome == "aborted" && seen_bag == fault_bag[i]) fault_aborted_at++;
          else if (outcome == "aborted") fault_aborted_before++;
        end
        if (fault_kind[i] == FAULT_NONE && outcome == "aborted") empty_aborted++;

        // Bags below the reported one as the model has them, the rest untouched
        if (fault_kind[i] != FAULT_DESC) begin
          errors += expect_bytes($sformatf("output of job %0d", i), out, 64'(written) * bag_bytes, 1'b1);
          errors += expect_bytes($sformatf("output of job %0d", i), out + 48'(written * bag_bytes),
                                 64'(num_bags - written) * bag_bytes, 1'b0);
        end else begin
          errors += expect_bytes($sformatf("output of job %0d", i), out, out_bytes_of(spans[i]), 1'b0);
        end
        if (errors != 0)
          stop_error($sformatf("round %0d job %0d: %0d output bytes differ from bags below %0d written and the rest untouched",
                               round, i, errors, written));
      end
    endtask

    // Log of the round in ring order: an ABORTED entry per ABORTED record and the model's entry
    // for every other non-zero record. Every entry is popped, then the model's log is emptied,
    // because the model has fault entries of jobs that the abort stopped first.
    task check_fault_log(input int q, input desc_t jobs[$], input int unsigned started, input int round);
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [63:0] cookie;
      logic [63:0] detail;
      logic [63:0] r_cookie;
      logic [31:0] r_status;
      logic [31:0] r_bag;
      int unsigned mi;
      longint unsigned mc;
      longint unsigned md;
      int unsigned e_info [$];
      logic [63:0] e_cookie [$];
      logic [63:0] e_detail [$];
      bit found;
      int count;
      for (int unsigned i = 0; i < started; i++) begin
        tb_record(q, i, r_cookie, r_status, r_bag);
        if (r_status[7:0] == CODE_OK) continue;
        if (r_status[7:0] == CODE_ABORTED) begin
          e_info.push_back({20'd0, 4'(q), CODE_ABORTED});
          e_cookie.push_back(jobs[i].cookie);
          e_detail.push_back(64'd0);
          continue;
        end
        found = 1'b0;
        for (int m = 0; m < emp_model_log_count() && !found; m++) begin
          emp_model_log_get(m, mi, mc, md);
          if (mc == jobs[i].cookie) begin
            found = 1'b1;
            e_info.push_back(mi);
            e_cookie.push_back(mc);
            e_detail.push_back(md);
          end
        end
        if (!found) stop_error($sformatf("round %0d job %0d has code %h, the model logged nothing", round, i,
                                         r_status[7:0]));
      end

      read_reg(REG_LOG_STATUS, status);
      count = int'(status[4:0]);
      if (count != e_info.size())
        stop_error($sformatf("round %0d log holds %0d entries, %0d expected", round, count, e_info.size()));
      for (int i = 0; i < count; i++) begin
        read_reg(REG_LOG_INFO, info);
        read_reg(REG_LOG_COOKIE_LO, lo);
        read_reg(REG_LOG_COOKIE_HI, hi);
        cookie = {hi, lo};
        read_reg(REG_LOG_DETAIL_LO, lo);
        read_reg(REG_LOG_DETAIL_HI, hi);
        detail = {hi, lo};
        if (i < e_info.size() && (info != e_info[i] || cookie != e_cookie[i] || detail != e_detail[i]))
          stop_error($sformatf("round %0d log entry %0d is %h %h %h, expected %h %h %h", round, i, info, cookie, detail,
                               e_info[i], e_cookie[i], e_detail[i]));
        apb_write_raw(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER);
      end
      while (emp_model_log_count() != 0)
        void'(emp_model_apb_write(32'(REG_LOG_CTRL), 32'd1 << LOG_CTRL_POP_BIT, 32'hF, 32'(USER)));
    endtask

    // Domain 0 with LINE_MAX 33 and FP32 rows of 17 lines, so one row is in flight at a time and
    // rows go out about one latency apart. Queue 0 faults out-of-bounds indices. Each round posts
    // a job with a fault, a job that fails validation and a job whose first bag is empty, and
    // writes ABORT early, or before, at or after the read that decides whether the fault's
    // position is reached.
    task test_abort_faults();
      localparam int ROUNDS = 16;
      localparam int ROW_LATENCY = 200;
      desc_t jobs[$];
      desc_t spans[$];
      desc_t desc;
      desc_t span;
      logic [47:0] before_cut[$];
      logic [31:0] count0;
      logic [31:0] value;
      longint unsigned first_at;
      longint unsigned second_at;
      longint unsigned anchor_at;
      longint unsigned cadence;
      longint unsigned abort_edge;
      longint unsigned done_edge;
      int unsigned started;
      int unsigned nonzero;
      int unsigned errors_before;
      int unsigned kind;
      int unsigned sweep;
      int offset;
      int log_start;
      int elog_start;
      bit issued[$];
      int q;
      int d;
      q = 0;
      d = 0;
      setup_domain(d);
      apb_write(dreg(d, DREG_LINE_MAX), 32'd33);
      setup_slot(d, 0, 128, 2048, 272, FMT_FP32);
      setup_queue(q, d, 3, 1'b1);
      apb_write(qreg(q, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      mem.set_backpressure(1'b0);
      mem.set_latency(20, 60);
      mem.add_latency_region(table_base(d, 0), 49'(128 * 2048), ROW_LATENCY, ROW_LATENCY);
      mem.write_log = 1'b1;
      mem.edge_log = 1'b1;

      for (int round = 0; round < ROUNDS; round++) begin
        kind = round % 4;
        sweep = (round / 4) % 4;
        stop_round_begin(q, count0, log_start, elog_start);
        shuffle_rows(128);
        jobs.delete();
        spans.delete();
        fault_gather(q, kind, 0, desc);
        jobs.push_back(desc);
        spans.push_back(desc);
        fault_bad_desc(q, 1, desc, span);
        jobs.push_back(desc);
        spans.push_back(span);
        fault_empty_first(q, 2, desc);
        jobs.push_back(desc);
        spans.push_back(desc);
        foreach (jobs[j]) post_job(jobs[j], 1'b0);
        ring_doorbell_raw(q);

        // Rows of job 0 before the cut, the last of which decides the fault
        before_cut.delete();
        for (int k = 0; k < int'(fault_cut[0]); k++)
          if (stop_read_kind[k] == STOP_ROW) before_cut.push_back(stop_read_addr[k]);

        if (sweep == SWEEP_EARLY) begin
          offset = int'(urand(80));
          write_abort_at(q, vif.cycle, offset, abort_edge);
          $display("tb: round %0d %s, ABORT about %0d cycles after the doorbell", round, fault_name(kind), offset);
        end else begin
          // The spacing of the first two rows gives the row cadence, and the sweep counts from
          // the AR of the row before the deciding one
          wait_read_ar(d, elog_start, before_cut[0], first_at);
          wait_read_ar(d, elog_start, before_cut[1], second_at);
          cadence = second_at - first_at;
          wait_read_ar(d, elog_start, before_cut[before_cut.size() - 2], anchor_at);
          case (sweep)
            SWEEP_BEFORE: offset = int'(urand(int'(cadence / 2)));
            SWEEP_AT: offset = int'(cadence) - 24 + int'(urand(40));
            default: offset = int'(cadence + cadence / 2 + urand(int'(cadence / 4)));
          endcase
          write_abort_at(q, anchor_at, offset, abort_edge);
          $display("tb: round %0d %s, ABORT %0d cycles after the AR of the row before the deciding one, cadence %0d",
                   round, fault_name(kind), abort_edge - anchor_at, cadence);
        end

        errors_before = stop_errors;
        wait_stop_done(q, abort_edge, round, done_edge);
        read_reg(qreg(q, QREG_HEAD), value);
        started = value;
        wait_cycles(ABORT_QUIET_CYCLES);
        stop_reads_issued(d, elog_start, abort_edge, round, issued);

        // The model runs the started jobs whole, with their faults
        for (int unsigned i = 0; i < started; i++)
          void'(emp_model_apb_write(32'(qreg(q, QREG_TAIL)), i + 1, 32'hF, 32'(USER)));
        void'(emp_model_apb_write(32'(qreg(q, QREG_CTRL)), 32'd1 << QCTRL_ABORT_BIT, 32'hF, 32'(PRIV)));
        void'(emp_model_apb_write(32'(qreg(q, QREG_TAIL)), q_tail[q], 32'hF, 32'(USER)));
        clear_injected_errors();

        check_record_writes(q, log_start, started);
        check_fault_round(q, jobs, spans, started, issued, round, nonzero);
        check_fault_log(q, jobs, started, round);
        check_abort_registers(q, started, count0, nonzero);
        $display("tb: round %0d: %0d of %0d jobs started, %0d non-zero records, %0d rule faults", round, started,
                 jobs.size(), nonzero, stop_errors - errors_before);

        foreach (spans[j])
          model_take_region(48'(spans[j].out_addr) - GUARD_BYTES, out_bytes_of(spans[j]) + 2 * GUARD_BYTES);
        model_take_region(q_cpl[q], 16 << q_log2[q]);
        wait_idle();
        check_memory();

        apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
        q_tail[q] = 0;
        q_posted[q] = count0 + started;
      end

      $display("tb: fault jobs: %0d ended with their fault, %0d ABORTED at its bag, %0d ABORTED before it", fault_won,
               fault_aborted_at, fault_aborted_before);
      $display("tb: %0d failed descriptors started, %0d jobs with an empty first bag ABORTED", desc_started,
               empty_aborted);
      if (fault_won == 0 || fault_aborted_at + fault_aborted_before == 0 || desc_started == 0 || empty_aborted == 0)
        stop_error("the sweep missed an outcome: a fault, an ABORTED fault job, a started failed descriptor or an ABORTED job with an empty first bag");
      stop_verdict("abort_faults");
      check_all();
    endtask
