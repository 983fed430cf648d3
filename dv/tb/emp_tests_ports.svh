// Port rules: burst shapes, write IDs and strobes, quota caps, unconsumed array entries, write
// errors and freezing under abort, included in the environment class

    // Small helpers

    function logic [63:0] burst_key(input logic [47:0] addr, input int unsigned beats);
      return {addr, 16'(beats)};
    endfunction

    // The bursts that read one row of a slot without the cache: every line the row touches, in
    // two bursts where it crosses 4 KB
    function void expect_row_bursts(input int d, input int s, input longint unsigned index,
                                    ref int unsigned expected [logic [63:0]]);
      logic [47:0] first;
      logic [47:0] last;
      logic [47:0] page_end;
      logic [63:0] key;
      first = row_addr(d, s, index) & ~48'd63;
      last = (row_addr(d, s, index) + 48'(row_bytes(slots[d][s].fmt, slots[d][s].dim)) - 48'd1) & ~48'd63;
      page_end = (first & ~48'hFFF) + 48'h1000;
      if (last < page_end) begin
        key = burst_key(first, int'((last - first) >> 6) + 1);
        expected[key] = expected.exists(key) ? expected[key] + 1 : 1;
      end else begin
        key = burst_key(first, int'((page_end - first) >> 6));
        expected[key] = expected.exists(key) ? expected[key] + 1 : 1;
        key = burst_key(page_end, int'((last - page_end) >> 6) + 1);
        expected[key] = expected.exists(key) ? expected[key] + 1 : 1;
      end
    endfunction

    function logic [47:0] slot_extent_end(input int d, input int s);
      logic [47:0] hi;
      hi = slots[d][s].base + 48'(slots[d][s].rows - 1) * 48'(slots[d][s].stride) +
           48'(row_bytes(slots[d][s].fmt, slots[d][s].dim));
      return (hi + 48'd63) & ~48'd63;
    endfunction

    function bit overlaps(input logic [47:0] lo, input logic [47:0] hi, input logic [47:0] a_lo,
                          input logic [47:0] a_hi);
      return lo < a_hi && a_lo < hi;
    endfunction

    // Random bags over one slot, with out-of-bounds rows now and then and entries before
    // offsets[0] that no bag consumes
    task mixed_job(input int q, input int slot, output desc_t desc, output longint rows[$]);
      int unsigned lens[$];
      int d;
      d = q_domain[q];
      rows.delete();
      for (int unsigned b = urange(1, 6); b > 0; b--) begin
        lens.push_back(urange(0, 8));
        for (int unsigned i = 0; i < lens[lens.size()-1]; i++)
          rows.push_back(urand(10) == 0 ? longint'(slots[d][slot].rows) + urand(4) : longint'(urand(slots[d][slot].rows)));
      end
      build_job(q, slot, urand(4), urand(2), urand(2), urand(2), lens, rows, desc, urand(3) == 0 ? urange(1, 5) : 0,
                urand(6) == 0);
    endtask

    // Read bursts

    // Every read burst against the rules of its kind. A row of a slot without the cache is read
    // as the lines it touches, in one burst or two where it crosses 4 KB, once per position with
    // an index in bounds. Out-of-bounds indices under the zero policy read nothing, descriptors
    // are one beat, array pieces one to four, and a descriptor that fails validation or whose
    // read fails has none of its arrays read.
    task test_axi_reads();
      desc_t desc;
      longint rows[$];
      int unsigned expected [logic [63:0]];
      logic [47:0] quiet_lo [$];
      logic [47:0] quiet_hi [$];
      logic [47:0] ring_line;
      logic [47:0] lo;
      logic [47:0] hi;
      logic [63:0] key;
      int unsigned row_reads;
      int unsigned desc_reads;
      int unsigned array_reads;
      int unsigned bad_jobs;
      int unsigned isize;
      int unsigned osize;
      int q;
      int kind;
      bit matched;

      setup_domain(0);
      setup_slot(0, 0, 300, 2052, 512, FMT_FP32);
      setup_slot(0, 1, 300, 136, 64, FMT_BF16);
      setup_slot(0, 2, 300, 72, 56, FMT_INT8);
      setup_slot(0, 3, 300, 12, 8, FMT_FP16);
      setup_queue(0, 0, 5, 1'b0);
      setup_queue(1, 0, 3, 1'b0);
      mem.read_log = 1'b1;
      bad_jobs = 0;

      for (int j = 0; j < 28; j++) begin
        q = j % 2;
        kind = (j % 4 == 3 || j % 8 == 2) ? int'(urand(5)) : -1;
        if (kind < 0) begin
          mixed_job(q, urand(SLOTS_PER_DOMAIN), desc, rows);
          foreach (rows[i])
            if (rows[i] >= 0 && rows[i] < longint'(slots[0][desc.slot].rows))
              expect_row_bursts(0, desc.slot, longint'(rows[i]), expected);
          post_job(desc);
          continue;
        end

        // A job that reads nothing, with lines of its own around its arrays
        void'(alloc(0, 256, 64, 1'b0));
        mixed_job(q, urand(SLOTS_PER_DOMAIN), desc, rows);
        void'(alloc(0, 256, 64, 1'b0));
        isize = desc.idx64 ? 8 : 4;
        osize = desc.off64 ? 8 : 4;
        quiet_lo.push_back(48'(desc.offset_addr));
        quiet_hi.push_back(48'(desc.offset_addr) + 48'((desc.num_bags + 1) * osize));
        quiet_lo.push_back(48'(desc.index_addr));
        quiet_hi.push_back(48'(desc.index_addr) + 48'((desc.num_indices + 1) * isize));
        if (desc.mode == MODE_WSUM) begin
          quiet_lo.push_back(48'(desc.weight_addr));
          quiet_hi.push_back(48'(desc.weight_addr) + 48'((desc.num_indices + 1) * 4));
        end
        case (kind)
          0: desc.out_addr = desc.out_addr + 8;
          1: desc.rsvd0 = 32'd1;
          2: desc.num_indices = 32'h0100_0000;
          3: desc.out_addr = 64'(WIN0_BASE + 48'd7 * WIN0_SIZE);
          default: begin
            // Only queue 0 keeps its ring line unused by later jobs
            if (q == 0) begin
              ring_line = q_ring[0] + 48'(64 * q_tail[0]);
              mem.add_read_error(ring_line, 64, AXI_RESP_SLVERR);
              emp_model_set_read_error(64'(ring_line), 64, AXI_RESP_SLVERR);
            end else begin
              desc.slot = 3;
              desc.ctrl_extra = 32'h0000_0040;
            end
          end
        endcase
        bad_jobs++;
        post_job(desc);
      end
      check_all();

      // Sort the bursts by kind
      row_reads = 0;
      desc_reads = 0;
      array_reads = 0;
      foreach (mem.rlog_id[i]) begin
        lo = mem.rlog_addr[i];
        hi = lo + 48'(64 * mem.rlog_beats[i]);
        if (mem.rlog_id[i][AXI_ID_W-1:AXI_SUB_W] != 3'd0)
          $fatal(1, "tb: read %h carries domain %0d in ARID %0d", lo, mem.rlog_id[i][AXI_ID_W-1:AXI_SUB_W],
                 mem.rlog_id[i]);
        matched = 1'b0;
        for (int s = 0; s < SLOTS_PER_DOMAIN; s++) begin
          if (lo < slots[0][s].base || lo >= slot_extent_end(0, s)) continue;
          key = burst_key(lo, mem.rlog_beats[i]);
          if (!expected.exists(key) || expected[key] == 0)
            $fatal(1, "tb: row read %h of %0d beats in slot %0d matches no row position still to read", lo,
                   mem.rlog_beats[i], s);
          expected[key]--;
          row_reads++;
          matched = 1'b1;
        end
        if (matched) continue;
        for (int k = 0; k < 2; k++) begin
          if (!overlaps(lo, hi, q_ring[k], q_ring[k] + 48'(64 << q_log2[k]))) continue;
          if (mem.rlog_beats[i] != 1)
            $fatal(1, "tb: descriptor read %h of queue %0d has %0d beats", lo, k, mem.rlog_beats[i]);
          desc_reads++;
          matched = 1'b1;
        end
        if (matched) continue;
        if (mem.rlog_beats[i] < 1 || mem.rlog_beats[i] > MAX_CTL_BEATS)
          $fatal(1, "tb: array read %h has %0d beats", lo, mem.rlog_beats[i]);
        foreach (quiet_lo[k])
          if (overlaps(lo, hi, quiet_lo[k], quiet_hi[k]))
            $fatal(1, "tb: read %h of %0d beats touches the arrays of a job that failed validation", lo,
                   mem.rlog_beats[i]);
        array_reads++;
      end
      foreach (expected[k64])
        if (expected[k64] != 0)
          $fatal(1, "tb: row burst %h of %0d beats read %0d times fewer than its positions", k64[63:16],
                 k64[15:0], expected[k64]);
      $display("tb: %0d row bursts as the rows give, %0d descriptor reads, %0d array reads, %0d jobs read no array",
               row_reads, desc_reads, array_reads, bad_jobs);
      if (bad_jobs == 0 || row_reads == 0) $fatal(1, "tb: the test made no failing job or no row read");
    endtask

    // Write bursts

    // Every write burst carries its own queue's ID and writes only that queue's outputs or its
    // completion ring. A record is one beat with the 16 bytes of its ring slot strobed, records
    // go out in ring order, and each goes out only after every output burst of its job has its
    // response. A job that failed validation writes no output byte.
    task test_axi_writes();
      desc_t desc;
      desc_t jobs [NUM_QUEUES][$];
      bit bad [NUM_QUEUES][$];
      int queues [4] = '{0, 3, 7, 12};
      int unsigned records [NUM_QUEUES];
      int job_of [$];
      int owner;
      int q;
      int j;
      int unsigned slot;
      int unsigned size;
      int unsigned strobed;
      int unsigned out_bursts;
      logic [AXI_STRB_W-1:0] strb;
      logic [47:0] a;
      logic [47:0] ring_end;

      setup_domain(0);
      setup_domain(1, 2);
      setup_slot(0, 0, 64, 80, 40, FMT_BF16);
      setup_slot(0, 1, 64, 96, 24, FMT_FP32);
      setup_slot(0, 2, 64, 208, 200, FMT_INT8);
      setup_slot(1, 0, 64, 272, 136, FMT_FP16);
      setup_slot(1, 1, 32, 2048, 512, FMT_FP32);
      setup_queue(0, 0, 2);
      setup_queue(3, 0, 3);
      setup_queue(7, 1, 2);
      setup_queue(12, 1, 4, 1'b0, 1'b1);
      mem.write_log = 1'b1;

      for (int n = 0; n < 48; n++) begin
        q = queues[urand(4)];
        random_job(q, urand(q_domain[q] == 0 ? 3 : 2), desc, 5, 6);
        bad[q].push_back(n % 6 == 5);
        if (n % 6 == 5) desc.out_addr = desc.out_addr + 4;
        jobs[q].push_back(desc);
        post_job(desc);
      end
      check_all();

      // Owner job of every output burst, by the bytes it strobes
      out_bursts = 0;
      foreach (mem.wlog_id[i]) begin
        q = int'(mem.wlog_id[i][QUEUE_W-1:0]);
        job_of.push_back(-1);
        if (mem.wlog_id[i][AXI_ID_W-1:QUEUE_W] != 2'b00 || (q != 0 && q != 3 && q != 7 && q != 12))
          $fatal(1, "tb: write %h with ID %0d, no queue of that number runs", mem.wlog_addr[i], mem.wlog_id[i]);
        ring_end = q_cpl[q] + 48'(16 << q_log2[q]);
        if (mem.wlog_addr[i] >= q_cpl[q] && mem.wlog_addr[i] < ring_end) continue;
        out_bursts++;
        owner = -1;
        strobed = 0;
        for (int k = 0; k < int'(mem.wlog_beats[i]); k++) begin
          strb = mem.wlog_strb[mem.wlog_strb_first[i] + k];
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (!strb[b]) continue;
            strobed++;
            a = mem.wlog_addr[i] + 48'(64 * k + b);
            if (owner >= 0 && a >= 48'(jobs[q][owner].out_addr) &&
                a < 48'(jobs[q][owner].out_addr) + 48'(out_bytes_of(jobs[q][owner])))
              continue;
            owner = -1;
            for (int n = 0; n < jobs[q].size(); n++)
              if (a >= 48'(jobs[q][n].out_addr) && a < 48'(jobs[q][n].out_addr) + 48'(out_bytes_of(jobs[q][n])))
                owner = n;
            if (owner < 0)
              $fatal(1, "tb: write %h of queue %0d strobes byte %h, outside every output of the queue",
                     mem.wlog_addr[i], q, a);
            if (job_of[i] >= 0 && owner != job_of[i])
              $fatal(1, "tb: write %h of queue %0d strobes the outputs of two jobs", mem.wlog_addr[i], q);
            job_of[i] = owner;
            if (bad[q][owner])
              $fatal(1, "tb: write %h of queue %0d strobes the output of a job that failed validation",
                     mem.wlog_addr[i], q);
          end
        end
        if (strobed == 0) $fatal(1, "tb: write %h of queue %0d strobes no byte", mem.wlog_addr[i], q);
      end

      // Records in ring order, after the responses of their job
      foreach (records[k]) records[k] = 0;
      foreach (mem.wlog_id[i]) begin
        q = int'(mem.wlog_id[i][QUEUE_W-1:0]);
        size = 1 << q_log2[q];
        ring_end = q_cpl[q] + 48'(16 * size);
        if (mem.wlog_addr[i] < q_cpl[q] || mem.wlog_addr[i] >= ring_end) continue;
        strb = mem.wlog_strb[mem.wlog_strb_first[i]];
        slot = records[q] % size;
        if (mem.wlog_beats[i] != 1 || mem.wlog_addr[i] != ((q_cpl[q] + 48'(16 * slot)) & ~48'd63) ||
            strb != (64'hFFFF << (16 * ((q_cpl[q][5:4] + slot) % 4))))
          $fatal(1, "tb: record %0d of queue %0d written at %h, %0d beats, strobes %h, for ring slot %0d",
                 records[q], q, mem.wlog_addr[i], mem.wlog_beats[i], strb, slot);
        if (records[q] >= jobs[q].size()) $fatal(1, "tb: queue %0d wrote more records than it had jobs", q);
        j = int'(records[q]);
        foreach (mem.wlog_id[k]) begin
          if (job_of[k] != j || int'(mem.wlog_id[k][QUEUE_W-1:0]) != q) continue;
          if (mem.wlog_b_cycle[k] == 0 || mem.wlog_b_cycle[k] >= mem.wlog_aw_cycle[i])
            $fatal(1, "tb: record %0d of queue %0d issued at cycle %0d, output write %h answered at cycle %0d",
                   j, q, mem.wlog_aw_cycle[i], mem.wlog_addr[k], mem.wlog_b_cycle[k]);
        end
        records[q]++;
      end
      foreach (queues[k]) begin
        q = queues[k];
        if (records[q] != jobs[q].size())
          $fatal(1, "tb: queue %0d wrote %0d records for %0d jobs", q, records[q], jobs[q].size());
      end
      $display("tb: %0d write bursts, %0d of them outputs, every one in its own queue's outputs or ring",
               mem.wlog_id.size(), out_bursts);
    endtask

    // Quotas

    // Reads in flight of a domain never pass its TAG_MAX, row lines in flight never pass its
    // LINE_MAX and the block never has more than 256 reads out. A read holds a tag from before
    // its AR until its last beat, and every row beat lands in a reorder line reserved before
    // the AR, so both counts at the port are bounds of what the domain holds.
    task quota_round(input int watches[$], input int unsigned tag_max[$], input int unsigned line_max[$],
                     input int unsigned jobs, input string what);
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int d;
      for (d = 0; d < 4; d++) begin
        mem.rd_out_dom_peak[d] = 0;
        mem.ar_watch_lines_peak[watches[d]] = 0;
      end
      for (int unsigned j = 0; j < jobs; j++) begin
        for (int q = 0; q < 8; q++) begin
          d = q / 2;
          lens.delete();
          rows.delete();
          for (int b = 0; b < (d == 1 || d == 2 ? 2 : 5); b++) begin
            lens.push_back(d == 1 ? urange(3, 6) : d == 2 ? urange(6, 10) : urange(8, 16));
            for (int unsigned i = 0; i < lens[b]; i++) rows.push_back(urand(slots[d][0].rows));
          end
          build_job(q, 0, urand(4), urand(2), urand(2), urand(2), lens, rows, desc);
          post_job(desc, 1'b0);
        end
      end
      for (int q = 0; q < 8; q++) ring_doorbell(q);
      wait_idle();
      for (d = 0; d < 4; d++) begin
        $display("tb: %s domain %0d: at most %0d reads (TAG_MAX %0d) and %0d row lines (LINE_MAX %0d) in flight",
                 what, d, mem.rd_out_dom_peak[d], tag_max[d], mem.ar_watch_lines_peak[watches[d]], line_max[d]);
        if (mem.rd_out_dom_peak[d] > int'(tag_max[d]))
          $fatal(1, "tb: %s domain %0d had %0d reads in flight, TAG_MAX %0d", what, d, mem.rd_out_dom_peak[d],
                 tag_max[d]);
        if (mem.ar_watch_lines_peak[watches[d]] > int'(line_max[d]))
          $fatal(1, "tb: %s domain %0d had %0d row lines in flight, LINE_MAX %0d", what, d,
                 mem.ar_watch_lines_peak[watches[d]], line_max[d]);
      end
      if (mem.rd_outstanding_max > NUM_TAGS) $fatal(1, "tb: %0d reads in flight", mem.rd_outstanding_max);

      // The caps must have been reached, or the round shows nothing
      if (mem.rd_out_dom_peak[0] < int'(tag_max[0]) - 2 || mem.ar_watch_lines_peak[watches[1]] < int'(line_max[1]) - 33)
        $fatal(1, "tb: %s did not load the caps of domains 0 and 1", what);
    endtask

    task test_quota_caps();
      int watches[$];
      int unsigned tag_max[$];
      int unsigned line_max[$];
      for (int d = 0; d < 4; d++) setup_domain(d);

      // Domain 0 is held by tags, 1 by lines with 33-line rows, 2 by tags with a line per tag
      // through the cache, and 3 runs on its reservation at the defaults
      tag_max = '{40, 256, 50, 256};
      line_max = '{512, 70, 512, 512};
      setup_slot(0, 0, 2048, 256, 128, FMT_BF16);
      setup_slot(1, 0, 256, 2052, 512, FMT_FP32);
      setup_slot(2, 0, 512, 512, 128, FMT_FP32, 1'b1, 1'b0, '0, 1'b1);
      setup_slot(3, 0, 512, 200, 96, FMT_FP16);
      for (int d = 0; d < 4; d++) begin
        apb_write(dreg(d, DREG_TAG_MAX), tag_max[d]);
        apb_write(dreg(d, DREG_LINE_MAX), line_max[d]);
        if (d < 3) mem.add_latency_region(table_base(d, 0), 49'(TABLE_SLOT_SPAN), 600, 900);
        watches.push_back(mem.watch_reads(table_base(d, 0), 49'(TABLE_SLOT_SPAN)));
      end
      apb_write(dreg(3, DREG_TAG_RSV), 32'd16);
      apb_write(dreg(3, DREG_LINE_RSV), 32'd64);
      for (int q = 0; q < 8; q++) setup_queue(q, q / 2, 5);
      quota_round(watches, tag_max, line_max, 2, "first round");

      // Smallest legal maximums, written while the queues are off
      for (int q = 0; q < 4; q++) cache_disable_queue(q);
      tag_max[0] = 33;
      line_max[1] = 33;
      apb_write(dreg(0, DREG_TAG_MAX), tag_max[0]);
      apb_write(dreg(1, DREG_LINE_MAX), line_max[1]);
      for (int q = 0; q < 4; q++) cache_enable_queue(q);
      quota_round(watches, tag_max, line_max, 1, "second round");
      check_all();
    endtask

    // Unconsumed array entries

    // Little-endian entry of an array in the testbench image
    function logic [63:0] entry_at(input logic [47:0] addr, input int unsigned bytes);
      logic [63:0] value;
      value = '0;
      for (int k = 0; k < int'(bytes); k++) value[8*k+:8] = tb_byte(addr + 48'(k));
      return value;
    endfunction

    function void push_entry(ref byte unsigned data[$], input logic [63:0] value, input int unsigned bytes);
      for (int k = 0; k < int'(bytes); k++) data.push_back(value[8*k+:8]);
    endfunction

    // Full lines of [base, base + bytes) that hold no byte of [used_lo, used_hi)
    function void unused_lines(input logic [47:0] base, input int unsigned bytes, input logic [47:0] used_lo,
                               input logic [47:0] used_hi, ref logic [47:0] lines[$]);
      for (logic [47:0] a = base; a + 48'd64 <= base + 48'(bytes); a += 64)
        if (a + 48'd64 <= used_lo || a >= used_hi) lines.push_back(a);
    endfunction

    // Moves the arrays of a built job to fresh lines, with lead entries before offsets[0] and
    // trail entries after the last bag, all out of bounds, and two lines past the offsets.
    // Returns the lines that hold no entry a bag consumes.
    task pad_arrays(inout desc_t desc, input int unsigned lead, input int unsigned trail, ref logic [47:0] unused[$]);
      byte unsigned data[$];
      int d;
      int unsigned isize;
      int unsigned osize;
      int unsigned used;
      int unsigned total;
      logic [47:0] base;
      logic [63:0] value;
      d = q_domain[desc.q];
      isize = desc.idx64 ? 8 : 4;
      osize = desc.off64 ? 8 : 4;
      used = desc.num_indices;
      total = lead + used + trail;

      // Indices, -1 or just past the row count outside the bags
      data.delete();
      for (int unsigned i = 0; i < total; i++) begin
        if (i >= lead && i < lead + used) value = entry_at(48'(desc.index_addr) + 48'(isize * (i - lead)), isize);
        else if (i % 3 == 0) value = '1;
        else value = 64'(slots[d][desc.slot].rows + i);
        push_entry(data, value, isize);
      end
      base = alloc(d, total * isize, 64, 1'b0);
      mem_write_bytes(base, data);
      unused_lines(base, total * isize, base + 48'(lead * isize), base + 48'((lead + used) * isize), unused);
      desc.index_addr = 64'(base);

      // Weights, one per index entry
      if (desc.mode == MODE_WSUM) begin
        data.delete();
        for (int unsigned i = 0; i < total; i++) begin
          if (i >= lead && i < lead + used) value = entry_at(48'(desc.weight_addr) + 48'(4 * (i - lead)), 4);
          else value = 64'(rand_fp32(1'b0));
          push_entry(data, value, 4);
        end
        base = alloc(d, total * 4, 64, 1'b0);
        mem_write_bytes(base, data);
        unused_lines(base, total * 4, base + 48'(lead * 4), base + 48'((lead + used) * 4), unused);
        desc.weight_addr = 64'(base);
      end

      // Offsets moved up by the lead
      data.delete();
      for (int unsigned b = 0; b <= desc.num_bags; b++)
        push_entry(data, entry_at(48'(desc.offset_addr) + 48'(osize * b), osize) + 64'(lead), osize);
      base = alloc(d, data.size() + 128, 64, 1'b0);
      mem_write_bytes(base, data);
      unused.push_back(((base + 48'(data.size()) - 48'd1) & ~48'd63) + 48'd64);
      unused.push_back(((base + 48'(data.size()) - 48'd1) & ~48'd63) + 48'd128);
      desc.offset_addr = 64'(base);
      desc.num_indices = total;
    endtask

    // Entries that no bag consumes are never checked: lead and trail indices out of bounds under
    // the fault policy, and read errors on lines that hold only such entries or lie past the
    // offsets, leave the job OK. An offset line that fails names the first bag with a bound in it.
    task test_array_unused();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] unused[$];
      logic [47:0] line;
      byte unsigned data[$];
      int unsigned modes [4] = '{MODE_SUM, MODE_WSUM, MODE_MEAN, MODE_MAX};
      setup_domain(0);
      setup_slot(0, 0, 100, 64, 32, FMT_BF16);
      setup_slot(0, 1, 100, 68, 16, FMT_FP32);
      setup_queue(0, 0, 5, 1'b1);
      setup_queue(1, 0, 4, 1'b0);

      // Lead and trail of at least two lines in every width and mode
      for (int j = 0; j < 8; j++) begin
        lens.delete();
        rows.delete();
        for (int b = 0; b < 4; b++) begin
          lens.push_back(urange(0, 6));
          for (int unsigned i = 0; i < lens[b]; i++) rows.push_back(urand(100));
        end
        build_job(j % 2 == 0 ? 0 : 1, j % 2, modes[j % 4], j % 3 == 0, j % 4 >= 2, urand(2), lens, rows, desc);
        unused.delete();
        pad_arrays(desc, 36 + urand(20), 36 + urand(20), unused);
        foreach (unused[i]) inject_read_error(unused[i], 64, i % 2 ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
        post_expect(desc, CODE_OK, $sformatf("unconsumed entries out of bounds, %0d failing lines", unused.size()),
                    4);
      end
      check_all();

      // Twenty bags whose int32 offsets 16 to 20 sit in the second line. When that line fails,
      // bag 15 is the first with a bound in it.
      lens.delete();
      rows.delete();
      for (int b = 0; b < 20; b++) begin
        lens.push_back(2);
        rows.push_back(urand(100));
        rows.push_back(urand(100));
      end
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      data.delete();
      for (int b = 0; b <= 20; b++) push32(data, 32'(2 * b));
      line = alloc(0, 128, 64, 1'b0);
      mem_write_bytes(line, data);
      desc.offset_addr = 64'(line);
      inject_read_error(line + 48'd64, 64, AXI_RESP_SLVERR);
      post_expect(desc, CODE_ARRAY_READ, "int32 offsets 16 to 20 on a failing line", 15);

      // int64 offsets 0 and 1 at the end of one line and 2 to 6 in the next. A failing first
      // line stops bag 0, a failing second line bag 1.
      for (int k = 0; k < 2; k++) begin
        lens = '{1, 2, 1, 0, 3, 1};
        rows = '{4, 5, 6, 7, 8, 9, 10, 11};
        build_job(0, 1, MODE_MEAN, 1'b0, 1'b1, 1'b0, lens, rows, desc);
        data.delete();
        push64(data, 64'd0);
        push64(data, 64'd1);
        push64(data, 64'd3);
        push64(data, 64'd4);
        push64(data, 64'd4);
        push64(data, 64'd7);
        push64(data, 64'd8);
        line = alloc(0, 128, 64, 1'b0);
        mem_write_bytes(line + 48'd48, data);
        desc.offset_addr = 64'(line + 48'd48);
        inject_read_error(line + 48'(64 * k), 64, AXI_RESP_DECERR);
        post_expect(desc, CODE_ARRAY_READ, k == 0 ? "int64 offsets 0 and 1 on a failing line" :
                                                    "int64 offsets 2 to 6 on a failing line", k);
      end
      check_all();
    endtask

    // Freezing under abort

    // A register write whose outcome the rules state, checked against the model as well
    task rule_write(input logic [15:0] addr, input logic [31:0] value, input logic [2:0] prot, input bit refused,
                    input string what, input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      logic err;
      int expected;
      expected = emp_model_apb_write(32'(addr), value, 32'(strb), 32'(prot));
      apb_xfer(1'b1, addr, value, strb, prot, rdata, err);
      if (err !== refused || expected != int'(refused))
        $fatal(1, "tb: %s (%h = %h strobes %b) gave PSLVERR %0d, model %0d, rules %0d", what, addr, value, strb, err,
               expected, refused);
      check_waits(1'b1, addr, what);
      if (!err) begin
        shadow[32'(addr)] = (sh(32'(addr)) & ~strobe_mask(strb)) | (value & strobe_mask(strb));
        update_permissions();
      end
    endtask

    // The first access cycle of a write to any slot register (base, rows, stride or SLOT_CFG),
    // accepted or refused, is a wait state, and no other access waits.
    task check_waits(input bit write, input logic [15:0] addr, input string what);
      int expected;
      expected = 0;
      if (write && addr[1:0] == 2'b00 && addr >= DOMAIN_BASE && addr < DOMAIN_BASE + NUM_DOMAINS * DOMAIN_STRIDE &&
          ((addr - DOMAIN_BASE) % DOMAIN_STRIDE) >= DREG_SLOT_BASE &&
          ((addr - DOMAIN_BASE) % DOMAIN_STRIDE) < DREG_SLOT_BASE + SLOTS_PER_DOMAIN * DREG_SLOT_STRIDE &&
          ((addr - DOMAIN_BASE - DREG_SLOT_BASE) % DREG_SLOT_STRIDE) <= SREG_CFG)
        expected = 1;
      if (apb_waits != expected)
        $fatal(1, "tb: %s (%s %h) took %0d wait states, %0d expected", what, write ? "write" : "read", addr,
               apb_waits, expected);
    endtask

    // Write of the current value that the rules refuse while the queue is ABORTING. A STATUS
    // read after it that still shows ABORTING proves the queue was active throughout.
    task aborting_probe(input int q, input logic [15:0] addr, input logic [31:0] value, input string what,
                        inout int unsigned hits);
      logic [31:0] status;
      logic err;
      read_reg(qreg(q, QREG_STATUS), status);
      if (!status[QSTATUS_ABORTING_BIT]) return;
      apb_probe(addr, value, PRIV, err);
      read_reg(qreg(q, QREG_STATUS), status);
      if (!status[QSTATUS_ABORTING_BIT]) return;
      if (!err) $fatal(1, "tb: %s accepted while queue %0d is ABORTING", what, q);
      hits++;
    endtask

    task test_freeze_abort();
      desc_t desc;
      desc_t jobs[$];
      int unsigned lens[$];
      longint rows[$];
      logic [31:0] value;
      logic [31:0] status;
      logic [31:0] irq_before;
      logic [31:0] count_before;
      logic [47:0] win0;
      logic [47:0] ring1;
      logic err;
      int unsigned hits;
      int unsigned aborted;
      int unsigned started;
      int watch_rows;
      int unavailable [5] = '{16'h0004, 16'h10C0, 16'h2030, 16'h1002, 16'h3000};

      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 512, 256, 128, FMT_BF16);
      setup_slot(0, 1, 64, 64, 16, FMT_FP32);
      setup_slot(1, 0, 64, 128, 32, FMT_FP32);
      setup_queue(0, 0, 3);
      setup_queue(4, 1, 3);
      apb_write(qreg(0, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      win0 = WIN0_BASE;

      // Queue 1 of domain 0 is configured and left off
      ring1 = alloc(0, 64 * 4, 64, 1'b0);
      q_cpl[1] = alloc(0, 16 * 4, 64, 1'b0);
      q_ring[1] = ring1;
      q_domain[1] = 0;
      q_log2[1] = 2;
      apb_write(qreg(1, QREG_RING_LO), ring1[31:0]);
      apb_write(qreg(1, QREG_RING_HI), 32'(ring1[47:32]));
      apb_write(qreg(1, QREG_CPL_LO), q_cpl[1][31:0]);
      apb_write(qreg(1, QREG_CPL_HI), 32'(q_cpl[1][47:32]));
      apb_write(qreg(1, QREG_CFG), (32'd0 << QCFG_DOMAIN_LSB) | 32'd2);

      // Reads are never refused and take no wait state, unlisted addresses read zero and refuse
      foreach (unavailable[i]) begin
        apb_xfer(1'b0, 16'(unavailable[i]), 32'd0, 4'd0, PRIV, value, err);
        if (err !== 1'b1 || value !== 32'd0)
          $fatal(1, "tb: read of unlisted address %h gave %h PSLVERR %0d", unavailable[i], value, err);
        check_waits(1'b0, 16'(unavailable[i]), "unlisted read");
        rule_write(16'(unavailable[i]), 32'h1, PRIV, 1'b1, "unlisted write");
      end
      apb_xfer(1'b0, sreg(0, 0, SREG_CFG), 32'd0, 4'd0, USER, value, err);
      if (err !== 1'b0) $fatal(1, "tb: unprivileged read of SLOT_CFG refused");
      check_waits(1'b0, sreg(0, 0, SREG_CFG), "SLOT_CFG read");
      rule_write(REG_ID, 32'h0, PRIV, 1'b1, "ID write");
      rule_write(qreg(0, QREG_STATUS), 32'h0, PRIV, 1'b1, "STATUS write");
      rule_write(qreg(0, QREG_HEAD), 32'h0, PRIV, 1'b1, "HEAD write");
      rule_write(dreg(2, DREG_WEIGHT), 32'd4, USER, 1'b1, "unprivileged WEIGHT");
      rule_write(dreg(2, DREG_WEIGHT), 32'd0, PRIV, 1'b1, "WEIGHT of zero");
      rule_write(dreg(2, DREG_WEIGHT), 32'd4, PRIV, 1'b0, "WEIGHT of an idle domain");
      rule_write(sreg(2, 0, SREG_CFG), 32'h8000_0040, PRIV, 1'b1, "SLOT_CFG with VALID and no rows");

      // ENABLE alone makes queue 0 and domain 0 active. An inactive queue of an active domain
      // keeps its own registers open.
      rule_write(dreg(0, DREG_TAG_MAX), 32'd256, PRIV, 1'b1, "TAG_MAX of an enabled domain");
      rule_write(dreg(0, DREG_LINE_RSV), 32'd0, PRIV, 1'b1, "LINE_RSV of an enabled domain");
      rule_write(dreg(0, DREG_WAY_MASK), 32'hF, PRIV, 1'b1, "WAY_MASK of an enabled domain");
      rule_write(wreg(0, 1, WREG_SIZE_HI), sh(wreg(0, 1, WREG_SIZE_HI)), PRIV, 1'b1, "window 1 size of an enabled domain");
      rule_write(sreg(0, 1, SREG_ROWS), 32'd64, PRIV, 1'b1, "slot 1 rows of an enabled domain");
      rule_write(sreg(0, 2, SREG_CFG), 32'd0, PRIV, 1'b1, "slot 2 CFG of an enabled domain");
      rule_write(dreg(0, DREG_WEIGHT), 32'd3, PRIV, 1'b0, "WEIGHT of an enabled domain");
      rule_write(qreg(0, QREG_RING_LO), q_ring[0][31:0], PRIV, 1'b1, "RING_LO of an enabled queue");
      rule_write(qreg(0, QREG_CPL_HI), 32'(q_cpl[0][47:32]), PRIV, 1'b1, "CPL_HI of an enabled queue");
      rule_write(qreg(0, QREG_CFG), sh(qreg(0, QREG_CFG)), PRIV, 1'b1, "CFG of an enabled queue");
      rule_write(qreg(0, QREG_TAIL), 32'd8, USER, 1'b1, "TAIL at the ring size");
      rule_write(qreg(1, QREG_RING_LO), ring1[31:0], PRIV, 1'b0, "RING_LO of a queue that is off");
      rule_write(qreg(1, QREG_TAIL), 32'd3, USER, 1'b0, "doorbell of a queue that is off");
      rule_write(qreg(1, QREG_TAIL), 32'd4, USER, 1'b1, "TAIL at the ring size of a queue that is off");
      rule_write(qreg(1, QREG_TAIL), 32'h100, USER, 1'b1, "TAIL byte 1, merged 0x103", 4'b0010);
      rule_write(qreg(1, QREG_TAIL), 32'h100, USER, 1'b0, "TAIL byte 0 of 0x00", 4'b0001);
      compare_reg(qreg(1, QREG_TAIL), "TAIL after a byte 0 write");
      rule_write(dreg(1, DREG_TAG_MAX), 32'd256, PRIV, 1'b1, "TAG_MAX of domain 1 with queue 4 enabled");
      rule_write(dreg(2, DREG_TAG_MAX), 32'd200, PRIV, 1'b0, "TAG_MAX of a domain without queues");

      // Domain 2 has no queue, so only the value rules apply. Rules see the merged value, and
      // reserved bits are dropped.
      rule_write(dreg(2, DREG_WEIGHT), 32'h0, PRIV, 1'b0, "WEIGHT byte 1 of zero", 4'b0010);
      rule_write(dreg(2, DREG_WEIGHT), 32'h0, PRIV, 1'b1, "WEIGHT byte 0 of zero", 4'b0001);
      rule_write(dreg(2, DREG_TAG_MAX), 32'h8000_00C8, PRIV, 1'b0, "TAG_MAX with bit 31 set");
      compare_reg(dreg(2, DREG_TAG_MAX), "TAG_MAX without its reserved bit");
      rule_write(dreg(2, DREG_TAG_RSV), 32'h0000_00C8, PRIV, 1'b0, "TAG_RSV at TAG_MAX");
      rule_write(dreg(2, DREG_TAG_MAX), 32'h0000_00C7, PRIV, 1'b1, "TAG_MAX below TAG_RSV");
      rule_write(dreg(2, DREG_TAG_MAX), 32'h0000_0100, PRIV, 1'b1, "TAG_MAX byte 1 of 1, merged 456", 4'b0010);
      compare_reg(dreg(2, DREG_TAG_MAX), "TAG_MAX after a refused byte write");
      rule_write(dreg(2, DREG_TAG_RSV), 32'd0, PRIV, 1'b0, "TAG_RSV back to zero");
      rule_write(wreg(2, 0, WREG_BASE_LO), 32'h20, PRIV, 1'b1, "window base with bit 5 set");
      rule_write(wreg(2, 0, WREG_SIZE_HI), 32'hFFFF, PRIV, 1'b0, "window of 2^48 - 2^32 bytes at zero");
      rule_write(wreg(2, 0, WREG_BASE_HI), 32'h1, PRIV, 1'b0, "the same window ending at 2^48");
      rule_write(wreg(2, 0, WREG_BASE_HI), 32'h2, PRIV, 1'b1, "the same window ending past 2^48");
      rule_write(wreg(2, 0, WREG_SIZE_LO), 32'h40, PRIV, 1'b1, "window size 64 bytes past 2^48");
      rule_write(wreg(2, 0, WREG_SIZE_HI), 32'h0, PRIV, 1'b0, "window size back to zero");
      rule_write(sreg(2, 1, SREG_STRIDE), 32'h6, PRIV, 1'b1, "stride of 6");
      rule_write(sreg(2, 1, SREG_BASE_LO), 32'hFFFF_FFC0, PRIV, 1'b0, "slot base 64 bytes below 2^48");
      rule_write(sreg(2, 1, SREG_BASE_HI), 32'hFFFF, PRIV, 1'b0, "slot base 64 bytes below 2^48");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8000_0010, PRIV, 1'b1, "VALID with no rows");
      rule_write(sreg(2, 1, SREG_ROWS), 32'd1, PRIV, 1'b0, "one row");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8000_0010, PRIV, 1'b1, "VALID with no stride");
      rule_write(sreg(2, 1, SREG_STRIDE), 32'd64, PRIV, 1'b0, "stride of 64");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8000_000C, PRIV, 1'b1, "VALID with DIM 12");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8000_0208, PRIV, 1'b1, "VALID with DIM 520");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8000_0010, PRIV, 1'b0, "one FP32 row of 64 bytes ending at 2^48");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8003_0038, PRIV, 1'b0, "one INT8 row of 64 bytes ending at 2^48");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8000_0018, PRIV, 1'b1, "one FP32 row of 96 bytes past 2^48");
      rule_write(sreg(2, 1, SREG_CFG), 32'h8003_0040, PRIV, 1'b1, "one INT8 row of 72 bytes past 2^48");
      rule_write(sreg(2, 1, SREG_CFG), 32'h0000_0000, PRIV, 1'b0, "slot 1 of domain 2 back to invalid");

      // The log controls read as zero, and POP on an empty log does nothing
      apb_xfer(1'b0, REG_LOG_CTRL, 32'd0, 4'd0, USER, value, err);
      if (err !== 1'b0 || value !== 32'd0) $fatal(1, "tb: LOG_CTRL reads %h PSLVERR %0d", value, err);
      rule_write(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER, 1'b0, "POP of an empty log");
      compare_reg(REG_LOG_STATUS, "LOG_STATUS after POP of an empty log");
      compare_reg(REG_LOG_INFO, "LOG_INFO of an empty log");
      apb_write(REG_CACHE_INVAL, 32'h0000_0003);

      // Enables of queue 1 with the ring size or a ring outside the windows refused
      rule_write(qreg(1, QREG_CFG), 32'd0, PRIV, 1'b0, "queue 1 LOG2_SIZE 0");
      rule_write(qreg(1, QREG_CTRL), 32'd1, PRIV, 1'b1, "enable with LOG2_SIZE 0");
      rule_write(qreg(1, QREG_CFG), 32'd13, PRIV, 1'b0, "queue 1 LOG2_SIZE 13");
      compare_reg(qreg(1, QREG_CFG), "queue 1 CFG holding LOG2_SIZE 13");
      rule_write(qreg(1, QREG_CTRL), 32'd1, PRIV, 1'b1, "enable with LOG2_SIZE 13");
      rule_write(qreg(1, QREG_CFG), 32'd2, PRIV, 1'b0, "queue 1 LOG2_SIZE 2");
      rule_write(qreg(1, QREG_RING_LO), 32'(win0 + WIN0_SIZE - 48'd128), PRIV, 1'b0, "ring across the window end");
      rule_write(qreg(1, QREG_CTRL), 32'd1, PRIV, 1'b1, "enable with the ring across the window end");
      rule_write(qreg(1, QREG_RING_LO), ring1[31:0], PRIV, 1'b0, "ring back in window 0");
      rule_write(qreg(1, QREG_CPL_HI), 32'h0, PRIV, 1'b0, "completion ring below the windows");
      rule_write(qreg(1, QREG_CTRL), 32'd1, PRIV, 1'b1, "enable with the completion ring outside the windows");
      rule_write(qreg(1, QREG_CPL_LO), 32'(WIN1_BASE), PRIV, 1'b0, "completion ring in window 1");
      rule_write(qreg(1, QREG_CPL_HI), 32'(WIN1_BASE >> 32), PRIV, 1'b0, "completion ring in window 1");
      rule_write(qreg(1, QREG_CTRL), 32'd1, PRIV, 1'b0, "enable with the rings in two windows");
      compare_reg(qreg(1, QREG_TAIL), "TAIL after enable");
      rule_write(qreg(1, QREG_CTRL), 32'd0, PRIV, 1'b0, "disable of an idle queue");

      // Three slow jobs on queue 0, and ABORT once its rows are in flight
      mem.write_log = 1'b1;
      mem.add_latency_region(table_base(0, 0), 49'(TABLE_SLOT_SPAN), 3000, 4000);
      watch_rows = mem.watch_reads(table_base(0, 0), 49'(TABLE_SLOT_SPAN));
      for (int j = 0; j < 3; j++) begin
        lens = '{8, 8, 8};
        rows.delete();
        for (int i = 0; i < 24; i++) rows.push_back(urand(512));
        build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
        save_job(desc);
        jobs.push_back(desc);
      end
      save_region(q_cpl[0], 16 << q_log2[0]);
      foreach (jobs[j]) post_job(jobs[j], j == 2);
      // The model ran all three at the doorbell, so all three must have started
      for (int waits = 0; ; waits++) begin
        read_reg(qreg(0, QREG_HEAD), value);
        if (value == 3 && mem.ar_watch_hits[watch_rows] >= 8) break;
        if (waits > 20000) $fatal(1, "tb: HEAD %0d and %0d row reads, no state to abort in", value,
                                  mem.ar_watch_hits[watch_rows]);
      end
      // ENABLE with ABORT aborts an active queue
      apb_write(qreg(0, QREG_CTRL), (32'd1 << QCTRL_ENABLE_BIT) | (32'd1 << QCTRL_ABORT_BIT));

      // While ABORTING, the domain and the queue stay frozen and ENABLE is refused
      hits = 0;
      aborting_probe(0, dreg(0, DREG_TAG_RSV), 32'd0, "TAG_RSV write", hits);
      aborting_probe(0, sreg(0, 3, SREG_STRIDE), 32'd0, "slot 3 STRIDE write", hits);
      aborting_probe(0, wreg(0, 0, WREG_BASE_LO), sh(wreg(0, 0, WREG_BASE_LO)), "window 0 base write", hits);
      aborting_probe(0, qreg(0, QREG_CPL_LO), q_cpl[0][31:0], "CPL_LO write", hits);
      aborting_probe(0, qreg(0, QREG_CFG), sh(qreg(0, QREG_CFG)), "queue CFG write", hits);
      aborting_probe(0, qreg(0, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT, "ENABLE", hits);
      read_reg(qreg(0, QREG_CTRL), value);
      if (value != 0) $fatal(1, "tb: CTRL %h while ABORTING", value);
      read_reg(qreg(0, QREG_STATUS), status);
      $display("tb: %0d writes refused while ABORTING, STATUS %h", hits, status);
      if (hits < 6) $fatal(1, "tb: the abort ended before every probe was made (%0d made)", hits);
      for (int waits = 0; !vif.irq[0]; waits++) begin
        if (waits > 100000) $fatal(1, "tb: no ABORT_DONE");
        @(negedge vif.clk);
      end
      if (mem.rd_out_dom[0] != 0 || mem.wr_out_q[0] != 0)
        $fatal(1, "tb: ABORT_DONE with %0d reads and %0d writes in flight", mem.rd_out_dom[0], mem.wr_out_q[0]);
      read_reg(qreg(0, QREG_HEAD), value);
      started = value;
      if (started != 3) $fatal(1, "tb: HEAD %0d after the abort, three jobs had started", started);
      check_record_writes(0, 0, started);
      check_abort_records(0, jobs, started, aborted);
      check_abort_log(0, jobs, started);
      check_abort_registers(0, started, 0, aborted);
      $display("tb: %0d of %0d started jobs aborted", aborted, started);
      reenable_and_run(0, 0, started, jobs);
      wait_queue_done(0);

      // ENABLE is refused while BUSY with ENABLE clear. Both jobs are started first, so the model,
      // which ran them at the doorbell, stays right.
      jobs.delete();
      for (int j = 0; j < 2; j++) begin
        lens = '{16, 16};
        rows.delete();
        for (int i = 0; i < 32; i++) rows.push_back(urand(512));
        build_job(0, 0, MODE_MEAN, 1'b0, 1'b0, 1'b1, lens, rows, desc);
        post_job(desc);
      end
      for (int waits = 0; ; waits++) begin
        read_reg(qreg(0, QREG_HEAD), value);
        if (value == q_tail[0]) break;
        if (waits > 20000) $fatal(1, "tb: queue 0 did not start its jobs");
      end
      apb_write(qreg(0, QREG_CTRL), 32'd0);
      read_reg(qreg(0, QREG_STATUS), status);
      if (!status[QSTATUS_BUSY_BIT]) $fatal(1, "tb: queue 0 idle right after disable with rows in flight");
      apb_probe(qreg(0, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT, PRIV, err);
      read_reg(qreg(0, QREG_STATUS), status);
      if (status[QSTATUS_BUSY_BIT] && !err) $fatal(1, "tb: ENABLE accepted while queue 0 is BUSY");
      if (!err) $fatal(1, "tb: the jobs ended before ENABLE was tried");

      // An enable once idle starts afresh and keeps CPL_COUNT and IRQ_STATUS
      for (int waits = 0; status[QSTATUS_BUSY_BIT]; waits += 50) begin
        if (waits > IDLE_TIMEOUT) $fatal(1, "tb: queue 0 still BUSY");
        wait_cycles(50);
        read_reg(qreg(0, QREG_STATUS), status);
      end
      read_reg(qreg(0, QREG_IRQ_STATUS), irq_before);
      read_reg(qreg(0, QREG_CPL_COUNT), count_before);
      if (!irq_before[QIRQ_CPL_BIT]) $fatal(1, "tb: IRQ_STATUS %h after two completions", irq_before);
      apb_write(qreg(0, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      read_reg(qreg(0, QREG_IRQ_STATUS), value);
      if (value != irq_before) $fatal(1, "tb: IRQ_STATUS %h after enable, %h before", value, irq_before);
      read_reg(qreg(0, QREG_CPL_COUNT), value);
      if (value != count_before) $fatal(1, "tb: CPL_COUNT %0d after enable, %0d before", value, count_before);
      compare_reg(qreg(0, QREG_HEAD), "HEAD after enable");
      compare_reg(qreg(0, QREG_TAIL), "TAIL after enable");
      q_tail[0] = 0;
      q_posted[0] = count_before;
      lens = '{2, 3};
      rows = '{1, 2, 3, 4, 5};
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      check_all();
    endtask

    // Write errors

    // Output bursts of queue q in the write log that failed, within [lo, hi)
    function bit failed_burst(input int q, input logic [63:0] addr, input logic [47:0] lo, input logic [47:0] hi);
      foreach (mem.wlog_id[i])
        if (mem.wlog_id[i] == 6'(q) && mem.wlog_resp[i] != AXI_RESP_OKAY && 64'(mem.wlog_addr[i]) == addr &&
            mem.wlog_addr[i] >= lo && mem.wlog_addr[i] < hi)
          return 1'b1;
      return 1'b0;
    endfunction

    // IRQ_ENABLE written, then irq two cycles later and IRQ_PENDING
    task irq_expect(input int q, input logic [31:0] enable, input bit level, input string what);
      logic [31:0] pending;
      apb_write(qreg(q, QREG_IRQ_ENABLE), enable, USER);
      wait_cycles(2);
      if (vif.irq[q] !== level) $fatal(1, "tb: irq[%0d] %b %s, %b expected", q, vif.irq[q], what, level);
      read_reg(REG_IRQ_PENDING, pending);
      if (pending[q] !== level) $fatal(1, "tb: IRQ_PENDING %h %s, bit %0d %b expected", pending, what, q, level);
      compare_reg(REG_IRQ_PENDING, $sformatf("IRQ_PENDING %s", what));
    endtask

    // A failed output write does not stop the job. Its other bags are written, the record carries
    // WRITE_ERR with BAG equal to NUM_BAGS, and the log names one of the job's bursts that failed.
    // A fault of the same job wins over its write error.
    task test_write_err();
      desc_t desc;
      desc_t jobs[$];
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] out;
      logic [31:0] status;
      logic [31:0] info;
      logic [31:0] lo;
      logic [31:0] hi;
      logic [63:0] cookie;
      logic [63:0] detail;
      int unsigned mi;
      longint unsigned mc;
      longint unsigned md;
      int count;
      int job;
      setup_domain(0);
      setup_slot(0, 0, 64, 512, 128, FMT_FP32);
      setup_slot(0, 1, 64, 96, 40, FMT_BF16);
      setup_queue(0, 0, 4, 1'b1);
      apb_write(qreg(0, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ERR_BIT, USER);
      mem.write_log = 1'b1;

      for (int c = 0; c < 6; c++) begin
        lens = '{4, 4, 4, 4, 4, 4};
        rows.delete();
        for (int i = 0; i < 24; i++) rows.push_back(urand(64));
        if (c == 3 || c == 4) rows[13] = 64;
        build_job(0, c % 2, c == 5 ? MODE_MAX : MODE_SUM, 1'b0, 1'b0, c == 1 || c == 4, lens, rows, desc);
        out = 48'(desc.out_addr);
        case (c)
          // Line 3 of bag 1
          0: begin
            inject_write_error((out + 48'd512 + 48'd192) & ~48'd63, 64, AXI_RESP_SLVERR);
            post_expect(desc, CODE_WRITE_ERR, "one failing line in bag 1", 6);
          end
          // Every line of the first and last bag
          1, 2: begin
            inject_write_error(out & ~48'd63, out_bytes_of(desc) / 6 + 64, AXI_RESP_DECERR);
            inject_write_error((out + 48'(out_bytes_of(desc) / 6 * 5)) & ~48'd63, out_bytes_of(desc) / 6 + 64,
                               AXI_RESP_SLVERR);
            post_expect(desc, CODE_WRITE_ERR, "failing first and last bags", 6);
          end
          // An out-of-bounds index in bag 3 and a failing line in bag 0
          3, 4: begin
            inject_write_error(out & ~48'd63, 64, AXI_RESP_SLVERR);
            post_expect(desc, CODE_INDEX_OOB, "fault in bag 3 and a failing line in bag 0", 3);
          end
          // A failing line in bag 5 alone
          default: begin
            inject_write_error((out + 48'(out_bytes_of(desc) - 1)) & ~48'd63, 64, AXI_RESP_SLVERR);
            post_expect(desc, CODE_WRITE_ERR, "one failing line in the last bag", 6);
          end
        endcase
        jobs.push_back(desc);
      end
      wait_idle();

      // The log in ring order, with any failing burst of the job as the WRITE_ERR detail
      read_reg(REG_LOG_STATUS, status);
      count = int'(status[4:0]);
      if (count != emp_model_log_count() || count != 6)
        $fatal(1, "tb: %0d log entries, model %0d, six jobs failed", count, emp_model_log_count());
      for (int i = 0; i < count; i++) begin
        read_reg(REG_LOG_INFO, info);
        read_reg(REG_LOG_COOKIE_LO, lo);
        read_reg(REG_LOG_COOKIE_HI, hi);
        cookie = {hi, lo};
        read_reg(REG_LOG_DETAIL_LO, lo);
        read_reg(REG_LOG_DETAIL_HI, hi);
        detail = {hi, lo};
        emp_model_log_get(0, mi, mc, md);
        job = -1;
        foreach (jobs[k]) if (jobs[k].cookie == cookie) job = k;
        if (info != mi || cookie != mc || job < 0)
          $fatal(1, "tb: log entry %0d is %h %h %h, model %h %h %h", i, info, cookie, detail, mi, mc, md);
        if (detail != md && !(info[7:0] == CODE_WRITE_ERR &&
                              failed_burst(0, detail, 48'(jobs[job].out_addr) & ~48'd63,
                                           48'(jobs[job].out_addr) + 48'(out_bytes_of(jobs[job])))))
          $fatal(1, "tb: log entry %0d code %h detail %h names no failed burst of its job (model %h)", i, info[7:0],
                 detail, md);
        $display("tb: log entry %0d code %h detail %h", i, info[7:0], detail);
        apb_write(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER);
      end
      read_reg(qreg(0, QREG_IRQ_STATUS), status);
      if (!status[QIRQ_ERR_BIT] || !vif.irq[0]) $fatal(1, "tb: IRQ_STATUS %h irq %b after six failed jobs", status, vif.irq[0]);

      // irq follows IRQ_STATUS and IRQ_ENABLE, and W1C takes only strobed bytes
      irq_expect(0, 32'd0, 1'b0, "with no enable");
      irq_expect(0, 32'd1 << QIRQ_CPL_BIT, 1'b1, "with CPL enabled");
      apb_write(qreg(0, QREG_IRQ_STATUS), 32'h7, USER, 4'b1110);
      compare_reg(qreg(0, QREG_IRQ_STATUS), "IRQ_STATUS after W1C without byte 0");
      apb_write(qreg(0, QREG_IRQ_STATUS), 32'd1 << QIRQ_ERR_BIT, USER);
      compare_reg(qreg(0, QREG_IRQ_STATUS), "IRQ_STATUS after ERR cleared");
      irq_expect(0, 32'd1 << QIRQ_ERR_BIT, 1'b0, "with ERR cleared and enabled alone");
      irq_expect(0, 32'h7, 1'b1, "with CPL still set");
      apb_write(qreg(0, QREG_IRQ_STATUS), 32'd1 << QIRQ_CPL_BIT, USER);
      irq_expect(0, 32'h7, 1'b0, "with IRQ_STATUS clear");
      check_all();
    endtask

    // Long bags

    // Bag lengths drawn from lo to hi, rows from the whole slot, some out of bounds
    function void long_bags(input int d, input int s, input int unsigned num_bags, input int unsigned lo,
                            input int unsigned hi, ref int unsigned lens[$], ref longint rows[$]);
      lens.delete();
      rows.delete();
      for (int unsigned b = 0; b < num_bags; b++) begin
        lens.push_back(urange(lo, hi));
        for (int unsigned i = 0; i < lens[b]; i++)
          rows.push_back(urand(50) == 0 ? longint'(slots[d][s].rows + urand(8)) : longint'(urand(slots[d][s].rows)));
      end
    endfunction

    // Bags of hundreds and thousands of rows span many index, weight and offset pieces, and jobs of
    // hundreds of short bags many offset pieces. Sum order, 1/len for long mean bags and faults deep
    // in a long bag come from the model, and the fault's code and bag from the rules.
    task test_long_bags();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      setup_domain(0);
      setup_slot(0, 0, 4096, 32, 8, FMT_FP32);
      setup_slot(0, 1, 1024, 128, 64, FMT_BF16);
      setup_slot(0, 2, 2048, 24, 16, FMT_INT8);
      setup_slot(0, 3, 512, 36, 16, FMT_FP16);
      setup_queue(0, 0, 4, 1'b0);
      setup_queue(1, 0, 3, 1'b1);

      lens = '{1000, 257, 700};
      rows.delete();
      for (int i = 0; i < 1957; i++) rows.push_back(urand(4096));
      build_job(0, 0, MODE_MEAN, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_expect(desc, CODE_OK, "mean bags of 1,000, 257 and 700 rows", 3);

      long_bags(0, 2, 2, 513, 1025, lens, rows);
      build_job(0, 2, MODE_WSUM, 1'b1, 1'b1, 1'b1, lens, rows, desc);
      post_expect(desc, CODE_OK, "weighted INT8 bags of 513 to 1,025 rows", 2);

      long_bags(0, 1, 600, 0, 3, lens, rows);
      build_job(0, 1, MODE_MAX, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_expect(desc, CODE_OK, "600 max bags of up to three rows", 600);

      long_bags(0, 0, 1, 4000, 4000, lens, rows);
      build_job(0, 0, MODE_SUM, 1'b1, 1'b0, 1'b1, lens, rows, desc, 100);
      post_expect(desc, CODE_OK, "one sum bag of 4,000 rows after 100 unconsumed entries", 1);

      long_bags(0, 3, 2, 2, 3, lens, rows);
      lens.push_back(2000);
      for (int i = 0; i < 2000; i++) rows.push_back(urand(512));
      build_job(0, 3, MODE_MEAN, 1'b0, 1'b1, 1'b0, lens, rows, desc);
      post_expect(desc, CODE_OK, "short mean bags before one of 2,000 rows", 3);

      // Fault policy: an out-of-bounds index at position 850 of bag 2
      long_bags(0, 0, 4, 900, 900, lens, rows);
      foreach (rows[i]) if (rows[i] >= 4096) rows[i] = urand(4096);
      rows[2 * 900 + 850] = 4096;
      build_job(1, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_expect(desc, CODE_INDEX_OOB, "index at the row count at position 850 of bag 2", 2);
      long_bags(0, 0, 3, 300, 700, lens, rows);
      foreach (rows[i]) if (rows[i] >= 4096) rows[i] = urand(4096);
      build_job(1, 0, MODE_WSUM, 1'b1, 1'b0, 1'b0, lens, rows, desc);
      post_expect(desc, CODE_OK, "weighted bags of 300 to 700 rows", 3);
      check_all();
    endtask
