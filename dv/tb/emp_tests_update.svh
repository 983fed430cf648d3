// Update job tests, included in the environment class

    localparam logic [47:0] UPD_TABLE = 48'h0050_0000_0000;
    localparam logic [47:0] UPD_TABLE_SPAN = 48'h0000_4000_0000;
    localparam logic [31:0] LR_SCATTER = 32'hBF80_0000;
    localparam logic [31:0] EPS_SMALL = 32'h322B_CC77;

    // Job building

    // Gradient kinds
    localparam int GRAD_RANDOM = 0;
    localparam int GRAD_EDGE = 1;
    localparam int GRAD_INTEGER = 2;

    // FP32 gradient values at the edges. 65520 and 65504 sit at the FP16 overflow threshold and
    // the largest FP16 value, and 2^-25 and 3 * 2^-25 are ties at the FP16 subnormal step.
    function logic [31:0] edge_gradient();
      logic [31:0] values [20] = '{32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h8000_0001, 32'h007F_FFFF,
                                   32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h477F_F000, 32'hC77F_F000,
                                   32'h477F_E000, 32'h3300_0000, 32'h33C0_0000, 32'h3F80_0000, 32'hBF80_0000,
                                   32'h3F00_0000, 32'h7149_F2CA, 32'h0080_0000, 32'h7F7F_FFFF, 32'h3380_0000};
      int unsigned r;
      r = urand(10);
      if (r < 5) return values[urand(20)];
      return rand_fp32(1'b0);
    endfunction

    function void write_gradients(input desc_t desc, input int kind);
      byte unsigned data[$];
      int unsigned dim;
      logic [31:0] value;
      dim = slots[q_domain[desc.q]][desc.slot].dim;
      for (int unsigned i = 0; i < desc.num_bags * dim; i++) begin
        case (kind)
          GRAD_EDGE: value = edge_gradient();
          GRAD_INTEGER: value = $shortrealtobits(shortreal'(int'(urand(9)) - 4));
          default: value = rand_fp32(1'b0);
        endcase
        push32(data, value);
      end
      mem_write_bytes(48'(desc.out_addr), data);
    endfunction

    // An update job over built arrays: OUT_ADDR becomes GRAD_ADDR and LR and EPS take the
    // descriptor words that gathers keep zero
    task build_update(input int q, input int slot, input int mode, input bit adagrad, input int unsigned lens[$],
                      input longint rows[$], input logic [31:0] lr, input logic [31:0] eps, input int grad_kind,
                      output desc_t desc, input int unsigned lead = 0);
      build_job(q, slot, mode, urand(2), urand(2), 1'b0, lens, rows, desc, lead);
      desc.ctrl_extra = (32'd1 << DESC_CTRL_UPDATE_BIT) | (32'(adagrad) << DESC_CTRL_ADAGRAD_BIT);
      desc.rsvd0 = lr;
      desc.rsvd1 = {32'd0, eps};
      write_gradients(desc, grad_kind);
    endtask

    // Rows for a job over one slot: bag lengths up to max_len with empty bags and bags of one
    function void update_bags(input int d, input int s, input int unsigned num_bags, input int unsigned max_len,
                              input int unsigned oob_pct, ref int unsigned lens[$], ref longint rows[$]);
      int unsigned pick;
      for (int unsigned b = 0; b < num_bags; b++) begin
        pick = urand(10);
        lens.push_back(pick == 0 ? 0 : pick == 1 ? 1 : urange(2, max_len));
        for (int unsigned i = 0; i < lens[b]; i++)
          rows.push_back(urand(100) < oob_pct ? longint'(slots[d][s].rows) : longint'(urand(slots[d][s].rows)));
      end
    endfunction

    // The model's code and ENTRY of the last job it ran for queue q, checked against the rules
    task expect_update(input int q, input int unsigned code, input int unsigned entry, input string what);
      int unsigned model_code;
      int unsigned model_entry;
      model_last_job(q, model_code, model_entry);
      if (model_code != code || model_entry != entry)
        $fatal(1, "tb: %s: the model gives code %h ENTRY %0d, the rules %h ENTRY %0d", what, model_code, model_entry,
               code, entry);
    endtask

    // Random table contents with the gap bytes of every stride filled as well, so a stray strobe shows
    task fill_update_slot(input int d, input int s, input bit specials);
      byte unsigned data[$];
      mem_fill_random(slots[d][s].base, slots[d][s].rows * slots[d][s].stride + 64);
      for (int unsigned r = 0; r < slots[d][s].rows; r++) begin
        data.delete();
        rand_row(data, slots[d][s].fmt, slots[d][s].dim, specials);
        if (slots[d][s].state) push32(data, rand_state(specials));
        write_row(d, s, r, data);
      end
    endtask

    // Numerics

    // FP32, FP16 and BF16 tables at dimensions 8 and 512 in sum, weighted sum and mean, with edge
    // rows, edge gradients, empty bags, bags of one and indices equal to the row count. Each slot
    // is updated by one queue only, so the order of its updates is the ring order.
    task test_upd_numerics(input bit adagrad);
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      byte unsigned data[$];
      int unsigned fmts [6] = '{FMT_FP32, FMT_FP32, FMT_FP16, FMT_FP16, FMT_BF16, FMT_BF16};
      int unsigned dims [6] = '{8, 512, 8, 512, 8, 512};
      logic [31:0] lrs [5] = '{LR_SCATTER, 32'h3F00_0000, 32'h3C23_D70A, 32'hBDCC_CCCD, 32'h8000_0000};
      logic [31:0] epss [4] = '{32'h0000_0000, EPS_SMALL, 32'h0000_0001, 32'h3F80_0000};
      int unsigned rb;
      int unsigned stride;
      int d;
      int s;
      int q;
      int unsigned entry;
      for (d = 0; d < 2; d++) setup_domain(d);
      for (int k = 0; k < 6; k++) begin
        d = k / 4;
        s = k % 4;
        rb = row_bytes(fmts[k], dims[k]);
        stride = ((rb + STATE_BYTES + 3) & ~3) + 4 * urand(3);
        setup_slot(d, s, DIMS_ROWS, stride, dims[k], fmts[k], 1'b0, 1'b0, '0, 1'b0, 1'b1, adagrad || k % 2 == 0);
        fill_update_slot(d, s, 1'b1);
        dims_edge_rows(d, s);
      end

      // Queue 2d takes slots 0 and 1 of domain d under the zero policy, queue 2d + 1 slots 2 and 3
      // under the fault policy
      for (q = 0; q < 4; q++) setup_queue(q, q / 2, 4, q % 2 == 1);

      for (int k = 0; k < 6; k++) begin
        d = k / 4;
        s = k % 4;
        q = 2 * d + s / 2;
        for (int mode = 0; mode < 3; mode++) begin
          lens.delete();
          rows.delete();
          dims_bags(dims[k] == 8 ? 10 : 4, 1'b1, lens, rows);
          if (q % 2 == 0) begin
            lens.push_back(3);
            rows.push_back(DIMS_ROWS);
            rows.push_back(0);
            rows.push_back(DIMS_ROWS);
          end
          build_update(q, s, mode, adagrad, lens, rows, lrs[urand(5)], epss[urand(4)], GRAD_EDGE, desc,
                       urand(3) == 0 ? 2 : 0);
          if (mode == MODE_WSUM) begin
            data.delete();
            for (int unsigned i = 0; i < desc.num_indices; i++) push32(data, edge_weight());
            mem_write_bytes(desc.weight_addr[47:0], data);
          end
          post_job(desc);
          if (q % 2 == 0) expect_update(q, CODE_OK, desc.num_indices, "update with indices at the row count");
        end

        // Fault policy: an index equal to the row count stops the job at its entry
        if (q % 2 == 1) begin
          lens = '{2, 3};
          rows = '{1, 2, 3, DIMS_ROWS, 5};
          build_update(q, s, MODE_SUM, adagrad, lens, rows, LR_SCATTER, EPS_SMALL, GRAD_RANDOM, desc);
          post_job(desc);
          entry = 3;
          expect_update(q, CODE_INDEX_OOB, entry, "index equal to the row count under the fault policy");
        end
      end
      check_all();
    endtask

    // A 72-byte stride of FP32 rows of dimension 16 with their state words, so rows straddle 4 KB
    // pages. SGD leaves the state words alone, and no write touches the last four bytes of a stride.
    task test_upd_stride72();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      longint straddle[$];
      setup_domain(0);
      setup_slot(0, 0, 400, 72, 16, FMT_FP32, 1'b0, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      fill_update_slot(0, 0, 1'b0);
      setup_queue(0, 0, 4);
      for (int r = 0; r < 400; r++) if ((72 * r) % 4096 + 68 > 4096) straddle.push_back(r);
      $display("tb: %0d of 400 rows with their state word straddle a 4 KB page", straddle.size());
      for (int j = 0; j < 12; j++) begin
        lens.delete();
        rows.delete();
        for (int b = 0; b < 4; b++) begin
          lens.push_back(urange(1, 6));
          for (int i = 0; i < int'(lens[b]); i++) rows.push_back(urand(2) == 0 ? straddle[urand(straddle.size())] : urand(400));
        end
        build_update(0, 0, j % 3, j % 2 == 1, lens, rows, urand(2) ? LR_SCATTER : 32'h3DCC_CCCD, EPS_SMALL, GRAD_RANDOM,
                     desc);
        post_job(desc);
      end
      check_all();
    endtask

    // Errors

    // SLVERR on the third beat of a four-beat row, while another domain updates its own rows
    task test_upd_rowerr();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] bad_row;
      for (int d = 0; d < 2; d++) begin
        setup_domain(d);
        setup_slot(d, 0, 128, 256, 64, FMT_FP32, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b0);
        setup_queue(d, d, 3);
      end
      bad_row = row_addr(0, 0, 77);
      mem.add_beat_error(bad_row, 2, AXI_RESP_SLVERR);
      emp_model_set_read_error(64'(bad_row) + 128, 64, AXI_RESP_SLVERR);
      for (int j = 0; j < 3; j++) begin
        lens = '{4, 4, 8, 4, 4};
        rows.delete();
        for (int i = 0; i < 24; i++) rows.push_back(i == 13 && j == 1 ? 77 : (i * 7 + 3 * j) % 77);
        build_update(0, 0, MODE_SUM, 1'b0, lens, rows, 32'h3E80_0000, 32'd0, GRAD_RANDOM, desc);
        post_job(desc);
        expect_update(0, j == 1 ? CODE_ROW_READ : CODE_OK, j == 1 ? 13 : 24, "update job with a failing row");
        rows.delete();
        for (int i = 0; i < 24; i++) rows.push_back(urand(128));
        build_update(1, 0, MODE_MEAN, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
        post_job(desc);
      end
      check_all();
    endtask

    // A gradient read error is ARRAY_READ at the first position of its bag, detail the gradient's
    // address, for SGD and Adagrad, with entries before offsets[0]
    task test_upd_graderr();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] grad;
      setup_domain(0);
      setup_slot(0, 0, 64, 260, 64, FMT_FP32, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      setup_slot(0, 1, 64, 132, 64, FMT_BF16, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      setup_queue(0, 0, 4);
      setup_queue(1, 0, 4);
      for (int j = 0; j < 4; j++) begin
        lens = '{3, 0, 4, 2};
        rows.delete();
        for (int i = 0; i < 9; i++) rows.push_back(urand(64));
        build_update(j % 2, j % 2, j < 2 ? MODE_SUM : MODE_WSUM, j % 2 == 1, lens, rows, 32'h3C23_D70A, EPS_SMALL,
                     GRAD_RANDOM, desc, j == 3 ? 5 : 0);

        // A line wholly inside the gradient of bag 2
        grad = 48'(desc.out_addr) + 48'(4 * 2 * 64);
        if (j != 2) inject_read_error(((grad + 48'd63) & ~48'd63) + 48'd64, 64, AXI_RESP_SLVERR);
        post_job(desc);
        if (j != 2) expect_update(j % 2, CODE_ARRAY_READ, 3 + (j == 3 ? 5 : 0), "gradient read error");
      end
      check_all();
    endtask

    // Bag 0 = [5, 9] and bag 1 = [3, 40]. Row 9's write gets SLVERR and row 40's read gets
    // SLVERR, so the job reports ROW_READ at entry 3 with WERR set.
    task test_upd_werr();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] entry;
      setup_domain(0);
      setup_slot(0, 0, 64, 256, 64, FMT_FP32, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b0);
      setup_queue(0, 0, 3);
      mem.write_log = 1'b1;
      inject_write_error(row_addr(0, 0, 9), 256, AXI_RESP_SLVERR);
      inject_read_error(row_addr(0, 0, 40), 256, AXI_RESP_SLVERR);

      // The failing read waits for the failed write's response
      mem.add_write_latency_region(row_addr(0, 0, 9), 256, 400, 400);
      mem.add_latency_region(row_addr(0, 0, 40), 256, 1200, 1200);
      lens = '{2, 2};
      rows = '{5, 9, 3, 40};
      build_update(0, 0, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_INTEGER, desc);
      post_job(desc);
      expect_update(0, CODE_ROW_READ, 3, "UR-4");
      check_all();
      tb_record(0, 0, cookie, status, entry);
      if (status[7:0] != CODE_ROW_READ || !status[8] || entry != 3)
        $fatal(1, "tb: UR-4 record STATUS %h ENTRY %0d, ROW_READ with WERR at entry 3 expected", status, entry);

      // A write error alone completes WRITE_ERR with WERR, and later jobs are clean
      lens = '{2, 3};
      rows = '{1, 9, 2, 9, 4};
      build_update(0, 0, MODE_MEAN, 1'b0, lens, rows, 32'h3F00_0000, 32'd0, GRAD_RANDOM, desc);
      post_job(desc);
      expect_update(0, CODE_WRITE_ERR, 5, "write error alone");
      rows = '{1, 2, 3, 4, 5};
      build_update(0, 0, MODE_SUM, 1'b0, lens, rows, 32'h3F00_0000, 32'd0, GRAD_RANDOM, desc);
      post_job(desc);
      check_all();
    endtask

    // A row that crosses a 4 KB page is written in two bursts, and only the second one gets SLVERR.
    // The row's entry must come back at that second response, so the same row named again in the
    // next job is read, and the job with the error completes WRITE_ERR with WERR at its last entry.
    task test_upd_split_werr();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] entry;
      logic [47:0] page;
      longint split_row;
      setup_domain(0);
      setup_slot(0, 0, 400, 72, 16, FMT_FP32, 1'b0, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      fill_update_slot(0, 0, 1'b0);
      setup_queue(0, 0, 4);
      mem.write_log = 1'b1;

      // Row 341 starts at byte 4072 of a page and its data runs 40 bytes into the next one
      split_row = 341;
      page = (row_addr(0, 0, split_row) + 48'd4095) & ~48'd4095;
      if (row_addr(0, 0, split_row) + 48'd68 <= page) $fatal(1, "tb: row %0d does not cross a page", split_row);
      inject_write_error(page, 64, AXI_RESP_SLVERR);

      lens = '{2, 2};
      rows = '{5, split_row, 9, 11};
      build_update(0, 0, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_INTEGER, desc);
      post_job(desc);
      expect_update(0, CODE_WRITE_ERR, 4, "second burst of a split row");

      // Repeats of the split row, with Adagrad reading and writing its state word across the page
      lens = '{3, 1};
      rows = '{split_row, split_row, 5, split_row};
      build_update(0, 0, MODE_SUM, 1'b1, lens, rows, 32'h3C23_D70A, EPS_SMALL, GRAD_INTEGER, desc);
      post_job(desc);
      expect_update(0, CODE_WRITE_ERR, 4, "split row repeated after its write error");
      check_all();
      tb_record(0, 0, cookie, status, entry);
      if (status[7:0] != CODE_WRITE_ERR || !status[8] || entry != 4)
        $fatal(1, "tb: split row record STATUS %h ENTRY %0d, WRITE_ERR with WERR at entry 4 expected", status, entry);
      tb_record(0, 1, cookie, status, entry);
      if (status[7:0] != CODE_WRITE_ERR || !status[8] || entry != 4)
        $fatal(1, "tb: repeat record STATUS %h ENTRY %0d, WRITE_ERR with WERR at entry 4 expected", status, entry);
    endtask

    // Abort

    // An update queue is aborted in mid-bag. The model then runs the started jobs with their
    // stops at the ENTRY the block reported, so every row must be either wholly updated or
    // untouched, and a later job over the same rows must read what was written.
    task test_upd_abort();
      desc_t jobs[$];
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [31:0] head;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] entry;
      int unsigned started;
      int unsigned aborted;
      int q;
      q = 1;
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 96, 260, 64, FMT_FP32, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      setup_slot(1, 0, 64, 256, 64, FMT_BF16, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b0);
      setup_queue(q, 0, 3);
      setup_queue(4, 1, 3);
      apb_write(qreg(q, QREG_IRQ_ENABLE), 32'd1 << QIRQ_ABORT_BIT, USER);
      mem.write_log = 1'b1;
      mem.add_latency_region(table_base(0, 0), 49'(TABLE_SLOT_SPAN), 600, 1400);
      mem.add_write_latency_region(table_base(0, 0), 49'(TABLE_SLOT_SPAN), 100, 600);

      // Two long Adagrad jobs, the model not told yet
      for (int j = 0; j < 2; j++) begin
        lens.delete();
        rows.delete();
        for (int b = 0; b < 8; b++) begin
          lens.push_back(12);
          for (int i = 0; i < 12; i++) rows.push_back(urand(96));
        end
        build_update(q, 0, MODE_WSUM, 1'b1, lens, rows, 32'h3C23_D70A, EPS_SMALL, GRAD_RANDOM, desc);
        jobs.push_back(desc);
        post_job(desc, 1'b0);
      end
      save_region(q_cpl[q], 16 << q_log2[q]);
      for (int j = 0; j < 3; j++) begin
        lens.delete();
        rows.delete();
        update_bags(1, 0, 6, 8, 0, lens, rows);
        build_update(4, 0, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
        post_job(desc);
      end
      ring_doorbell_raw(q);

      // Abort once some rows of the first bag are written and the bag is not done
      for (int waits = 0; mem.aw_count_q[q] < 5; waits++) begin
        if (waits > 100000) $fatal(1, "tb: queue %0d wrote no rows to abort after", q);
        @(posedge vif.clk);
      end
      abort_queue(q, 100000, 1'b0);
      read_reg(qreg(q, QREG_HEAD), head);
      started = head;

      // The model runs each started job up to the block's stop point
      aborted = 0;
      for (int unsigned i = 0; i < started; i++) begin
        tb_record(q, i, cookie, status, entry);
        $display("tb: update job %0d of queue %0d ends with code %h ENTRY %0d", i, q, status[7:0], entry);
        if (status[7:0] == CODE_ABORTED) begin
          aborted++;
          emp_model_set_abort_entry(q, longint'(entry));
        end
        void'(emp_model_apb_write(32'(qreg(q, QREG_TAIL)), i + 1, 32'hF, 32'(USER)));
      end
      void'(emp_model_apb_write(32'(qreg(q, QREG_CTRL)), 32'd1 << QCTRL_ABORT_BIT, 32'hF, 32'(PRIV)));
      if (aborted == 0) $fatal(1, "tb: no update job of queue %0d was aborted", q);
      for (int unsigned i = started; i < jobs.size(); i++)
        if (expect_bytes($sformatf("record %0d", i), q_cpl[q] + 48'(16 * i), 16, 1'b0) != 0)
          $fatal(1, "tb: queue %0d wrote a record for job %0d, which never started", q, i);
      check_record_writes(q, 0, started);

      // TAIL still holds the aborted doorbell, so the registers are compared after the re-enable
      wait_idle();
      check_log();
      check_memory();

      // The same rows again from the re-enabled queue
      apb_write(qreg(q, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
      q_tail[q] = 0;
      q_posted[q] = started;
      lens = '{12, 12};
      rows.delete();
      for (int i = 0; i < 24; i++) rows.push_back(urand(96));
      build_update(q, 0, MODE_SUM, 1'b1, lens, rows, LR_SCATTER, EPS_SMALL, GRAD_RANDOM, desc);
      post_job(desc);
      check_all();
    endtask

    // Repeats

    // One row repeated in a bag, across bags, from two queues of one domain and from two domains
    // at once. Scatter-add of small integers is exact, so the final rows do not depend on which
    // update goes first.
    task test_upd_repeat();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      byte unsigned data[$];
      logic [47:0] base;
      base = table_base(0, 0);
      for (int d = 0; d < 2; d++) begin
        setup_domain(d);
        setup_slot(d, 0, 16, 64, 16, FMT_FP32, 1'b0, 1'b0, base, 1'b0, 1'b1, 1'b0);
      end
      for (int r = 0; r < 16; r++) begin
        data.delete();
        for (int e = 0; e < 16; e++) push32(data, $shortrealtobits(shortreal'(int'(urand(41)) - 20)));
        write_row(0, 0, r, data);
      end
      setup_queue(0, 0, 4);
      setup_queue(1, 0, 4);
      setup_queue(2, 1, 4);

      // Bag [7, 7] alone first, so its second position waits on the first one's entry
      lens = '{2};
      rows = '{7, 7};
      build_update(0, 0, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_INTEGER, desc);
      post_job(desc);
      wait_idle();
      lens = '{3, 1, 2};
      rows = '{7, 7, 7, 7, 3, 7};
      build_update(0, 0, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_INTEGER, desc);
      post_job(desc);
      wait_idle();

      // Three queues in two domains over the same few rows
      for (int j = 0; j < 6; j++) begin
        for (int q = 0; q < 3; q++) begin
          lens.delete();
          rows.delete();
          for (int b = 0; b < 6; b++) begin
            lens.push_back(urange(1, 8));
            for (int i = 0; i < int'(lens[b]); i++) rows.push_back(urand(4) == 0 ? 7 : urand(16));
          end
          build_update(q, 0, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_INTEGER, desc);
          post_job(desc, 1'b0);
        end
      end
      for (int q = 0; q < 3; q++) ring_doorbell(q);
      check_all();
    endtask

    // Shared read port

    // Domain 0 runs SGD on FP32 rows of dim elements whose write responses take 2,000 cycles while
    // domain 1 gathers. Domain 1 must keep at least half the read rate it has alone. Every quota
    // register keeps its reset value.
    task test_upd_slow_wr(input int unsigned dim = 16);
      localparam int WINDOW = 20000;
      localparam logic [47:0] SLOW_TABLE = UTIL_TABLE + 48'h1000_0000;
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      longint unsigned beats0;
      longint unsigned cycle0;
      real alone;
      real shared;
      int gathering[$];
      int unsigned stride;
      string update_quota;
      string gather_quota;
      string lines;
      stride = 4 * dim;
      if (stride == 64) lines = "1 line";
      else lines = $sformatf("%0d lines", stride / 64);
      util_setup(1);
      mem.set_pattern(1'b1, UTIL_TABLE, 49'h1000_0000 + 49'(UTIL_ROWS) * 49'(stride));
      setup_domain(0);
      setup_slot(0, 0, UTIL_ROWS, stride, dim, FMT_FP32, 1'b0, 1'b0, SLOW_TABLE, 1'b0, 1'b1, 1'b0);
      mem.add_write_latency_region(SLOW_TABLE, 49'(UTIL_ROWS) * 49'(stride), 2000, 2000);
      quota_text(0, update_quota);
      quota_text(1, gather_quota);
      setup_queue(0, 0, 4);
      setup_queue(1, 1, 5);
      for (int j = 0; j < 20; j++) begin
        util_job(1, 32, desc);
        post_job(desc, 1'b0);
      end
      ring_doorbell(1);

      // Domain 1 alone
      wait_cycles(3000);
      beats0 = mem.r_beats_dom[1];
      cycle0 = vif.cycle;
      wait_cycles(WINDOW);
      alone = real'(mem.r_beats_dom[1] - beats0) / real'(vif.cycle - cycle0);

      // Then with the slow update domain
      for (int j = 0; j < 4; j++) begin
        lens.delete();
        rows.delete();
        for (int b = 0; b < 16; b++) begin
          lens.push_back(32);
          for (int i = 0; i < 32; i++) rows.push_back(urand(UTIL_ROWS));
        end
        foreach (rows[i]) model_take_pattern(row_addr(0, 0, rows[i]), stride);
        build_update(0, 0, MODE_SUM, 1'b0, lens, rows, 32'h3C23_D70A, 32'd0, GRAD_RANDOM, desc);
        post_job(desc, 1'b0);
      end
      ring_doorbell(0);
      wait_cycles(3000);
      beats0 = mem.r_beats_dom[1];
      cycle0 = vif.cycle;
      wait_cycles(WINDOW);
      shared = real'(mem.r_beats_dom[1] - beats0) / real'(vif.cycle - cycle0);
      if (mem.r_beats_dom[0] == 0) $fatal(1, "tb: the update domain read nothing in the window");
      gathering = '{1};
      check_backlog(gathering, "the gathering domain");
      $display("%s: update rows FP32 dim %0d (%s), update domain %s, gathering domain %s: gathering domain reads %.3f beats a cycle alone and %.3f beside slow updates (%.1f%%)",
               test_name, dim, lines, update_quota, gather_quota, alone, shared, 100.0 * shared / alone);
      check_all();
      if (shared < alone / 2.0)
        $fatal(1, "tb: gathering domain kept %.1f%% of its read rate beside slow updates, below 50%%",
               100.0 * shared / alone);
    endtask

    // Two update domains weighted 3:1 on one-line rows with small reservations, so update table
    // entries run out before the bus does. The two queues of a domain update separate halves of
    // its table, because the order of their updates of one row is free.
    task test_upd_fairness();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      real share;
      int queues[$];
      int unsigned jobs [2] = '{64, 24};
      mem.set_backpressure(1'b0);
      mem.set_latency(150, 250);
      mem.set_pattern(1'b1, UPD_TABLE, 49'(UPD_TABLE_SPAN) * 2);
      mem.add_write_latency_region(UPD_TABLE, 49'(UPD_TABLE_SPAN) * 2, 150, 250);
      for (int d = 0; d < 2; d++) begin
        setup_domain(d, d == 0 ? 3 : 1);
        setup_slot(d, 0, UTIL_ROWS, 64, 16, FMT_FP32, 1'b0, 1'b0, UPD_TABLE + 48'(d) * UPD_TABLE_SPAN, 1'b0, 1'b1, 1'b0);
        apb_write(dreg(d, DREG_TAG_RSV), 32'd8);
        apb_write(dreg(d, DREG_LINE_RSV), 32'd32);
        apb_write(dreg(d, DREG_ENT_RSV), 32'd4);
        setup_queue(2 * d, d, 7);
        setup_queue(2 * d + 1, d, 7);
      end
      for (int j = 0; j < int'(jobs[0]); j++) begin
        for (int q = 0; q < 4; q++) begin
          if (j >= int'(jobs[q / 2])) continue;
          lens.delete();
          rows.delete();
          for (int b = 0; b < 16; b++) begin
            lens.push_back(32);
            for (int i = 0; i < 32; i++) rows.push_back((q % 2) * (UTIL_ROWS / 2) + urand(UTIL_ROWS / 2));
          end
          foreach (rows[i]) model_take_pattern(row_addr(q / 2, 0, rows[i]), 64);
          build_update(q, 0, MODE_SUM, 1'b0, lens, rows, 32'h3C23_D70A, 32'd0, GRAD_RANDOM, desc);
          post_job(desc, 1'b0);
        end
      end
      for (int q = 0; q < 4; q++) ring_doorbell(q);
      measure_split(20000, 200000, 0, 1, share);
      queues = '{0, 1};
      check_backlog(queues, "domain 0");
      queues = '{2, 3};
      check_backlog(queues, "domain 1");
      check_all();
      $display("upd_fairness: weight 3 update domain %.2f%%, weight 1 update domain %.2f%% of read bytes", share,
               100.0 - share);
      if (share < 72.0 || share > 78.0) $fatal(1, "tb: weight 3 domain got %.2f%% of read bytes, not 75 +- 3", share);
    endtask

    // Read-bus utilization for FP32 dimension 128 updates, bags of 32 over 2^20 rows, read and
    // write-response latency 150 to 250 cycles. Adagrad rows carry their state word in a ninth line.
    task test_upd_util(input bit adagrad);
      localparam int JOBS_PER_QUEUE = 4;
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int unsigned stride;
      int unsigned lines;
      longint unsigned total_beats;
      real utilization;
      real floor;
      stride = adagrad ? 576 : 512;
      lines = stride / 64;
      floor = adagrad ? 75.0 : 85.0;
      mem.set_backpressure(1'b0);
      mem.set_latency(150, 250);
      mem.set_pattern(1'b1, UPD_TABLE, 49'(UPD_TABLE_SPAN) * 2);
      mem.add_write_latency_region(UPD_TABLE, 49'(UPD_TABLE_SPAN) * 2, 150, 250);
      for (int d = 0; d < 2; d++) begin
        setup_domain(d);
        setup_slot(d, 0, UTIL_ROWS, stride, 128, FMT_FP32, 1'b0, 1'b0, UPD_TABLE + 48'(d) * UPD_TABLE_SPAN, 1'b0,
                   1'b1, adagrad);
        setup_queue(d, d, 4);
      end
      for (int j = 0; j < JOBS_PER_QUEUE; j++) begin
        for (int q = 0; q < 2; q++) begin
          lens.delete();
          rows.delete();
          for (int b = 0; b < 64; b++) begin
            lens.push_back(32);
            for (int i = 0; i < 32; i++) rows.push_back(urand(UTIL_ROWS));
          end
          foreach (rows[i]) model_take_pattern(row_addr(q, 0, rows[i]), stride);
          build_update(q, 0, MODE_SUM, adagrad, lens, rows, 32'h3C23_D70A, EPS_SMALL, GRAD_RANDOM, desc);
          post_job(desc, 1'b0);
        end
      end
      total_beats = 2 * JOBS_PER_QUEUE * 64 * (32 * lines + 8);
      ring_doorbell(0);
      ring_doorbell(1);
      measure_utilization(total_beats, utilization);
      if (adagrad) $display("read-bus utilization: %.1f%% for FP32 dimension 128 row-wise Adagrad updates", utilization);
      else $display("read-bus utilization: %.1f%% for FP32 dimension 128 SGD updates", utilization);
      check_all();
      if (utilization < floor)
        $fatal(1, "tb: read-bus utilization %.1f%% is below %.0f%%", utilization, floor);
    endtask

    // Reset

    // Reset while update rows are read and written, an APB write in the first cycle after reset,
    // then an update job over the rows that the reset left half done
    task test_upd_reset();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [31:0] value;
      setup_domain(0);
      setup_domain(1);
      setup_slot(0, 0, 100, 260, 64, FMT_FP32, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      setup_slot(1, 0, 100, 260, 128, FMT_BF16, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      setup_slot(1, 1, 100, 128, 32, FMT_FP32);
      setup_queue(0, 0, 3);
      setup_queue(1, 1, 3);
      setup_queue(2, 1, 3);
      for (int j = 0; j < 5; j++) begin
        lens.delete();
        rows.delete();
        update_bags(0, 0, 6, 12, 0, lens, rows);
        build_update(0, 0, urand(3), 1'b0, lens, rows, 32'h3C23_D70A, 32'd0, GRAD_RANDOM, desc);
        post_job(desc, j == 4);
        lens.delete();
        rows.delete();
        update_bags(1, 0, 6, 12, 0, lens, rows);
        build_update(1, 0, urand(3), 1'b1, lens, rows, 32'h3C23_D70A, EPS_SMALL, GRAD_RANDOM, desc);
        post_job(desc, j == 4);
        random_job(2, 1, desc, 6, 12);
        post_job(desc, j == 4);
      end

      // Reads and row writes both in flight
      for (int waits = 0; mem.aw_count_q[0] < 6 || mem.aw_count_q[1] < 6 || mem.rd_outstanding < 4; waits++) begin
        if (waits > 200000) $fatal(1, "tb: no update traffic to reset into");
        @(posedge vif.clk);
      end
      @(posedge vif.clk);
      #3;
      vif.rst_n = 1'b0;
      emp_model_reset();
      tb_state_reset();
      mem.clear_errors();
      repeat (4) @(posedge vif.clk);

      // Memory keeps whatever rows were written before the reset
      model_sync_memory();
      apb_write(dreg(0, DREG_ENT_MAX), 32'd64, PRIV, 4'hF, 1'b1, 1'b1);
      read_reg(REG_ID, value);
      if (value != ID_VALUE) $fatal(1, "tb: ID reads %h after reset", value);
      compare_reg(dreg(0, DREG_ENT_MAX), "ENT_MAX after reset");
      compare_reg(dreg(1, DREG_ENT_MAX), "ENT_MAX after reset");
      compare_reg(dreg(1, DREG_ENT_RSV), "ENT_RSV after reset");
      for (int q = 0; q < 3; q++) begin
        compare_reg(qreg(q, QREG_STATUS), "STATUS after reset");
        compare_reg(qreg(q, QREG_CPL_COUNT), "CPL_COUNT after reset");
      end
      if (vif.irq !== '0) $fatal(1, "tb: irq %h after reset", vif.irq);

      // The same slots and rows again
      for (int d = 0; d < 2; d++) setup_domain(d);
      setup_slot(0, 0, 100, 260, 64, FMT_FP32, 1'b0, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      setup_slot(1, 0, 100, 260, 128, FMT_BF16, 1'b0, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      setup_queue(5, 0, 2);
      setup_queue(6, 1, 2);
      lens = '{3, 1, 0, 6};
      rows = '{5, 6, 5, 8, 9, 10, 11, 5, 13, 14};
      build_update(5, 0, MODE_SUM, 1'b1, lens, rows, LR_SCATTER, EPS_SMALL, GRAD_RANDOM, desc);
      post_job(desc);
      build_update(6, 0, MODE_MEAN, 1'b0, lens, rows, 32'h3F00_0000, 32'd0, GRAD_RANDOM, desc);
      post_job(desc);
      check_all();
    endtask

    // Registers and validation

    // ENT_RSV and ENT_MAX reset values and quota rules, the SLOT_CFG refusals of UPDATE slots,
    // and the descriptor checks of update jobs, each against the rules and the model
    task test_upd_validate();
      desc_t desc;
      desc_t good;
      int unsigned lens[$];
      longint rows[$];
      logic [31:0] fp32_64;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        compare_reg(dreg(d, DREG_ENT_RSV), "ENT_RSV at reset");
        compare_reg(dreg(d, DREG_ENT_MAX), "ENT_MAX at reset");
        if (emp_model_apb_read(32'(dreg(d, DREG_ENT_MAX))) != 128) $fatal(1, "tb: the model's ENT_MAX is not 128");
      end

      // Entry quotas: maximum 1 to 128, reservation at most the maximum, at most 127 reserved
      rule_write(dreg(0, DREG_ENT_MAX), 32'd0, PRIV, 1'b1, "ENT_MAX 0");
      rule_write(dreg(0, DREG_ENT_MAX), 32'd129, PRIV, 1'b1, "ENT_MAX 129");
      rule_write(dreg(0, DREG_ENT_MAX), 32'd1, PRIV, 1'b0, "ENT_MAX 1");
      rule_write(dreg(0, DREG_ENT_RSV), 32'd2, PRIV, 1'b1, "ENT_RSV above ENT_MAX");
      rule_write(dreg(0, DREG_ENT_RSV), 32'd1, PRIV, 1'b0, "ENT_RSV equal to ENT_MAX");
      rule_write(dreg(0, DREG_ENT_MAX), 32'd0, PRIV, 1'b1, "ENT_MAX below ENT_RSV");
      rule_write(dreg(0, DREG_ENT_MAX), 32'd128, PRIV, 1'b0, "ENT_MAX 128");
      rule_write(dreg(0, DREG_ENT_RSV), 32'd100, PRIV, 1'b0, "ENT_RSV 100");
      rule_write(dreg(1, DREG_ENT_RSV), 32'd28, PRIV, 1'b1, "reservations summing to 128");
      rule_write(dreg(1, DREG_ENT_RSV), 32'd27, PRIV, 1'b0, "reservations summing to 127");
      rule_write(dreg(2, DREG_ENT_RSV), 32'd1, PRIV, 1'b1, "reservations summing to 128");
      rule_write(dreg(2, DREG_ENT_RSV), 32'h100, PRIV, 1'b0, "ENT_RSV 256, field bits 7:0 zero");
      rule_write(dreg(0, DREG_ENT_RSV), 32'd0, PRIV, 1'b0, "ENT_RSV 0");
      rule_write(dreg(1, DREG_ENT_RSV), 32'd0, PRIV, 1'b0, "ENT_RSV 0");
      rule_write(dreg(1, DREG_ENT_MAX), 32'd64, USER, 1'b1, "unprivileged ENT_MAX");

      // UPDATE slots: not CACHEABLE, not INT8, stride at least the row and its state word
      setup_domain(0);
      fp32_64 = (32'd1 << SLOT_CFG_VALID_BIT) | (32'(FMT_FP32) << SLOT_CFG_FMT_LSB) | 32'd64;
      rule_write(sreg(0, 1, SREG_BASE_LO), 32'(table_base(0, 1)), PRIV, 1'b0, "slot base");
      rule_write(sreg(0, 1, SREG_BASE_HI), 32'(table_base(0, 1) >> 32), PRIV, 1'b0, "slot base");
      rule_write(sreg(0, 1, SREG_ROWS), 32'd64, PRIV, 1'b0, "slot rows");
      rule_write(sreg(0, 1, SREG_STRIDE), 32'd256, PRIV, 1'b0, "stride 256");
      rule_write(sreg(0, 1, SREG_CFG), fp32_64 | (32'd1 << SLOT_CFG_UPDATE_BIT), PRIV, 1'b0, "UPDATE, stride = row");
      rule_write(sreg(0, 1, SREG_CFG), fp32_64 | (32'd1 << SLOT_CFG_UPDATE_BIT) | (32'd1 << SLOT_CFG_STATE_BIT),
                 PRIV, 1'b1, "UPDATE and STATE, stride below row + 4");
      rule_write(sreg(0, 1, SREG_CFG), fp32_64 | (32'd1 << SLOT_CFG_UPDATE_BIT) | (32'd1 << SLOT_CFG_CACHE_BIT),
                 PRIV, 1'b1, "UPDATE with CACHEABLE");
      rule_write(sreg(0, 1, SREG_CFG), fp32_64 | (32'd1 << SLOT_CFG_STATE_BIT) | (32'd1 << SLOT_CFG_CACHE_BIT),
                 PRIV, 1'b0, "STATE with CACHEABLE, no UPDATE");
      rule_write(sreg(0, 1, SREG_CFG), (32'd1 << SLOT_CFG_VALID_BIT) | (32'd1 << SLOT_CFG_UPDATE_BIT) |
                 (32'(FMT_INT8) << SLOT_CFG_FMT_LSB) | 32'd64, PRIV, 1'b1, "UPDATE on INT8");
      rule_write(sreg(0, 1, SREG_STRIDE), 32'd252, PRIV, 1'b0, "stride 252");
      rule_write(sreg(0, 1, SREG_CFG), fp32_64 | (32'd1 << SLOT_CFG_UPDATE_BIT), PRIV, 1'b1,
                 "UPDATE, stride below the row");
      rule_write(sreg(0, 1, SREG_STRIDE), 32'd260, PRIV, 1'b0, "stride 260");
      rule_write(sreg(0, 1, SREG_CFG), fp32_64 | (32'd1 << SLOT_CFG_UPDATE_BIT) | (32'd1 << SLOT_CFG_STATE_BIT),
                 PRIV, 1'b0, "UPDATE and STATE, stride = row + 4");
      slots[0][1] = '{1'b1, table_base(0, 1), 64, 260, 64, FMT_FP32, 1'b1, 1'b1};
      setup_slot(0, 0, 64, 132, 64, FMT_BF16, 1'b1, 1'b0, '0, 1'b0, 1'b1, 1'b0);
      setup_slot(0, 2, 64, 128, 32, FMT_FP32);
      fill_update_slot(0, 1, 1'b0);

      // Frozen while the domain is active
      setup_queue(0, 0, 5, 1'b1);
      rule_write(dreg(0, DREG_ENT_MAX), 32'd128, PRIV, 1'b1, "ENT_MAX of an active domain");
      rule_write(dreg(0, DREG_ENT_RSV), 32'd0, PRIV, 1'b1, "ENT_RSV of an active domain");

      // Descriptor checks in the order of the rules
      lens = '{2, 1};
      rows = '{1, 2, 3};
      build_update(0, 1, MODE_SUM, 1'b1, lens, rows, LR_SCATTER, EPS_SMALL, GRAD_RANDOM, good);
      post_expect(good, CODE_OK, "Adagrad on an UPDATE and STATE slot", 3);
      build_update(0, 2, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      post_expect(desc, CODE_BAD_SLOT, "update on a slot without UPDATE", 0);
      build_update(0, 0, MODE_SUM, 1'b1, lens, rows, LR_SCATTER, EPS_SMALL, GRAD_RANDOM, desc);
      post_expect(desc, CODE_BAD_SLOT, "Adagrad on a slot without STATE", 0);
      build_update(0, 3, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      post_expect(desc, CODE_BAD_SLOT, "update on an invalid slot", 0);
      build_update(0, 1, MODE_MAX, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      post_expect(desc, CODE_BAD_FIELD, "update in max mode", 0);
      build_update(0, 1, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      desc.out_bf16 = 1'b1;
      post_expect(desc, CODE_BAD_FIELD, "update with OUT_BF16", 0);
      build_update(0, 1, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      desc.rsvd1[32] = 1'b1;
      post_expect(desc, CODE_BAD_FIELD, "update with bytes 60 to 63 set", 0);
      build_update(0, 1, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      desc.ctrl_extra[18] = 1'b1;
      post_expect(desc, CODE_BAD_FIELD, "update with CTRL bit 18", 0);
      build_update(0, 1, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      desc.out_addr[52] = 1'b1;
      post_expect(desc, CODE_BAD_FIELD, "GRAD_ADDR above 2^48", 0);
      build_update(0, 1, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      desc.num_bags = 0;
      post_expect(desc, CODE_BAD_COUNT, "update without bags", 0);
      build_update(0, 1, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      desc.out_addr = desc.out_addr + 8;
      post_expect(desc, CODE_BAD_ALIGN, "GRAD_ADDR not a multiple of 16", 0);
      build_update(0, 1, MODE_SUM, 1'b0, lens, rows, LR_SCATTER, 32'd0, GRAD_RANDOM, desc);
      desc.out_addr = 64'(WIN0_BASE + WIN0_SIZE - 48'd256);
      post_expect(desc, CODE_BAD_RANGE, "gradients past the window", 0);

      // Gathers keep ADAGRAD, LR and EPS at zero, and may read an UPDATE slot
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.ctrl_extra = 32'd1 << DESC_CTRL_ADAGRAD_BIT;
      post_expect(desc, CODE_BAD_FIELD, "gather with ADAGRAD", 0);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.rsvd0 = LR_SCATTER;
      post_expect(desc, CODE_BAD_FIELD, "gather with LR", 0);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.rsvd1 = {32'd0, EPS_SMALL};
      post_expect(desc, CODE_BAD_FIELD, "gather with EPS", 0);
      build_job(0, 1, MODE_MAX, 1'b0, 1'b0, 1'b1, lens, rows, desc);
      post_expect(desc, CODE_OK, "gather of an UPDATE slot", 2);
      build_update(0, 1, MODE_WSUM, 1'b1, lens, rows, 32'h3C23_D70A, EPS_SMALL, GRAD_RANDOM, desc);
      post_expect(desc, CODE_OK, "Adagrad after the refusals", 3);
      check_all();
    endtask

    // Long random run

    // Gathers and updates on eight queues in four domains, with random latencies, backpressure,
    // failing rows, gradients and row writes. Slot 0 of a domain is updated only by its even
    // queue and slot 3 only by its odd one, and gathers read slots 1 and 2, so every outcome is
    // fixed by the ring order of each queue.
    task test_upd_stress();
      localparam int ROUNDS = 120;
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      int unsigned fmts [3] = '{FMT_FP32, FMT_FP16, FMT_BF16};
      int unsigned dims [6] = '{8, 16, 24, 64, 128, 256};
      int unsigned fmt;
      int unsigned dim;
      int unsigned need;
      bit state;
      bit room;
      bit grad_error;
      int unsigned wait_gap;
      int s;
      int d;
      mem.write_log = 1'b1;
      mem.set_latency(20, 400);
      for (d = 0; d < 4; d++) begin
        setup_domain(d, urange(1, 6));
        apb_write(dreg(d, DREG_ENT_MAX), urange(8, 128));
        apb_write(dreg(d, DREG_ENT_RSV), urand(16));
        apb_write(dreg(d, DREG_LINE_RSV), urand(48));
        for (s = 0; s < SLOTS_PER_DOMAIN; s += 3) begin
          fmt = fmts[urand(3)];
          dim = dims[urand(6)];
          state = urand(2);
          need = row_bytes(fmt, dim) + (state ? STATE_BYTES : 0);
          setup_slot(d, s, urange(64, 200), (need + 63) & ~63, dim, fmt, 1'b0, 1'b0, '0, 1'b0, 1'b1, state);
          fill_update_slot(d, s, urand(4) == 0);

          // A failing read line and a failing write line in half the tables. Rows are line aligned,
          // so each line belongs to one row.
          if (urand(2) == 0) begin
            inject_read_error(row_addr(d, s, urand(slots[d][s].rows)), 4, urand(2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
            inject_write_error(row_addr(d, s, urand(slots[d][s].rows)), 4, AXI_RESP_SLVERR);
          end
        end
        stress_slot(d, 1);
        stress_slot(d, 2);
      end
      for (int q = 0; q < 8; q++) setup_queue(q, q / 2, urange(3, 5), urand(3) == 0);

      for (int round = 0; round < ROUNDS; round++) begin
        for (int q = 0; q < 8; q++) begin
          for (int j = urand(3); j > 0; j--) begin
            ring_room(q, room);
            if (!room) break;
            d = q / 2;
            if (urand(2) == 0) begin
              random_job(q, 1 + urand(2), desc, 6, 12, 2);
              if (urand(100) < 3 && desc.num_indices > 0)
                inject_read_error((48'(desc.index_addr) + 48'((desc.idx64 ? 8 : 4) * urand(desc.num_indices))) & ~48'd63,
                                  64, AXI_RESP_DECERR);
              if (urand(100) < 3)
                inject_write_error((48'(desc.out_addr) + 48'(urand(out_bytes_of(desc)))) & ~48'd63, 64, AXI_RESP_SLVERR);
              out_lo[desc.cookie] = 48'(desc.out_addr) & ~48'd63;
              out_hi[desc.cookie] = 48'(desc.out_addr) + 48'(out_bytes_of(desc));
            end else begin
              s = q % 2 == 0 ? 0 : 3;
              grad_error = urand(100) < 4;
              lens.delete();
              rows.delete();
              update_bags(d, s, urange(1, 6), 10, 3, lens, rows);
              build_update(q, s, urand(3), slots[d][s].state && urand(2), lens, rows,
                           urand(3) == 0 ? LR_SCATTER : 32'h3C23_D70A, urand(2) ? EPS_SMALL : 32'd0,
                           urand(4) == 0 ? GRAD_EDGE : GRAD_RANDOM, desc, urand(4) == 0 ? urange(1, 3) : 0);
              if (grad_error)
                inject_read_error((48'(desc.out_addr) + 48'(urand(desc.num_bags * slots[d][s].dim * 4))) & ~48'd63,
                                  64, AXI_RESP_SLVERR);
              out_lo[desc.cookie] = slots[d][s].base;
              out_hi[desc.cookie] = slots[d][s].base + 48'(slots[d][s].rows * slots[d][s].stride);
            end
            post_job(desc);
          end
        end
        if (round % 10 == 0) begin
          mem.set_backpressure(urand(2));
          mem.set_latency(urange(10, 100), urange(150, 800));
        end
        wait_gap = urange(200, 1500);
        while (wait_gap > 0) begin
          wait_cycles(wait_gap < 250 ? wait_gap : 250);
          wait_gap -= wait_gap < 250 ? wait_gap : 250;
          drain_log();
        end
      end
      wait_idle_draining();
      compare_logs();
      while (emp_model_log_count() > 0)
        void'(emp_model_apb_write(32'(REG_LOG_CTRL), 32'd1 << LOG_CTRL_POP_BIT, 32'hF, 32'(USER)));
      void'(emp_model_apb_write(32'(REG_LOG_CTRL), 32'd1 << LOG_CTRL_CLEAR_BIT, 32'hF, 32'(USER)));
      check_all();
      $display("upd_stress: %0d jobs in %0d cycles, %0d log entries, %0d read error beats", job_serial, vif.cycle,
               emp_model_history_count(), mem.rd_error_beats);
    endtask
