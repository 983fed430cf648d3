// Zero rows under weighted sum and slot extents at the top of the address space, included in the environment class

    // Small helpers

    // One output element of a bag, from the testbench memory or from the model
    function logic [31:0] out_element(input desc_t desc, input int unsigned bag, input int unsigned e,
                                      input bit from_model);
      logic [47:0] a;
      logic [31:0] value;
      int unsigned size;
      size = desc.out_bf16 ? 2 : 4;
      a = 48'(desc.out_addr) + 48'((bag * slots[q_domain[desc.q]][desc.slot].dim + e) * size);
      value = '0;
      for (int k = 0; k < int'(size); k++) value[8*k+:8] = from_model ? model_byte(a + 48'(k)) : tb_byte(a + 48'(k));
      return value;
    endfunction

    function logic [31:0] out_nan(input desc_t desc);
      return desc.out_bf16 ? {16'd0, BF16_QNAN} : FP32_QNAN;
    endfunction

    // The rules give every element of the bag; the model must agree
    task rule_bag(input desc_t desc, input int unsigned bag, input logic [31:0] value, input string what);
      logic [31:0] model;
      for (int unsigned e = 0; e < slots[q_domain[desc.q]][desc.slot].dim; e++) begin
        model = out_element(desc, bag, e, 1'b1);
        if (model !== value)
          $fatal(1, "tb: %s, bag %0d element %0d: the model gives %h, the rules %h", what, bag, e, model, value);
      end
    endtask

    // Output of a finished job against the model, with the first differing element of each bag.
    // Returns the number of bags that differ.
    function int unsigned compare_bags(input desc_t desc, input string what);
      logic [31:0] seen;
      logic [31:0] expected;
      int unsigned dim;
      int unsigned wrong;
      int unsigned bad;
      dim = slots[q_domain[desc.q]][desc.slot].dim;
      bad = 0;
      for (int unsigned b = 0; b < desc.num_bags; b++) begin
        wrong = 0;
        for (int unsigned e = 0; e < dim; e++) begin
          seen = out_element(desc, b, e, 1'b0);
          expected = out_element(desc, b, e, 1'b1);
          if (seen !== expected) begin
            if (wrong == 0) $display("tb: %s, bag %0d element %0d holds %h, model %h", what, b, e, seen, expected);
            wrong++;
          end
        end
        if (wrong != 0) begin
          $display("tb: %s, bag %0d differs in %0d of %0d elements", what, b, wrong, dim);
          bad++;
        end
      end
      return bad;
    endfunction

    // Weighted sum with one given weight per position
    task weighted_job(input int q, input int slot, input bit out_bf16, input int unsigned lens[$],
                      input longint rows[$], input logic [31:0] weights[$], output desc_t desc);
      byte unsigned data[$];
      if (weights.size() != rows.size()) $fatal(1, "tb: %0d weights for %0d positions", weights.size(), rows.size());
      build_job(q, slot, MODE_WSUM, 1'b0, 1'b0, out_bf16, lens, rows, desc);
      foreach (weights[i]) push32(data, weights[i]);
      mem_write_bytes(48'(desc.weight_addr), data);
    endtask

    // Zero rows under weighted sum

    localparam int unsigned ZW_ROWS = 10;
    localparam int unsigned ZW_NEG_ZERO_ROW = 0;
    localparam int unsigned ZW_MINUS_ONE_ROW = 1;

    // Indices at or above the row count read as zero rows of +0 elements, weighted as any other
    // row, so an infinite or NaN weight on one gives NaN in every element of its bag, and a
    // negative finite weight gives -0 products that leave a bag of zero rows at +0. Mean and max
    // keep +0 elements, and follow the weighted jobs on the same queue so that a weight left
    // over from them would show. Slot 0 is FP32 at dimension 16, slots 1 and 2 are FP16 and BF16
    // at dimension 512, so a zero row spans many chunks.
    task test_zero_weight();
      desc_t desc;
      desc_t jobs[$];
      string names[$];
      string what;
      int unsigned lens[$];
      longint rows[$];
      logic [31:0] weights[$];
      logic [31:0] specials [4] = '{32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000, 32'h7F80_0001};
      logic [15:0] neg_zero [3] = '{16'h8000, 16'h8000, 16'h8000};
      logic [15:0] minus_one [3] = '{16'h0000, 16'hBC00, 16'hBF80};
      byte unsigned data[$];
      int unsigned mode;
      int unsigned bad;
      int unsigned bad_jobs;
      int unsigned bags;

      setup_domain(0);
      setup_slot(0, 0, ZW_ROWS, 64, 16, FMT_FP32);
      setup_slot(0, 1, ZW_ROWS, 1024, 512, FMT_FP16);
      setup_slot(0, 2, ZW_ROWS, 1024, 512, FMT_BF16);
      setup_queue(0, 0, 5, 1'b0);
      for (int s = 0; s < 3; s++) begin
        data.delete();
        const_row(data, slots[0][s].fmt, slots[0][s].dim, 32'h8000_0000, neg_zero[s]);
        write_row(0, s, ZW_NEG_ZERO_ROW, data);
        data.delete();
        const_row(data, slots[0][s].fmt, slots[0][s].dim, 32'hBF80_0000, minus_one[s]);
        write_row(0, s, ZW_MINUS_ONE_ROW, data);
      end

      // FP32 at dimension 16: bag 0 is [12] and bag 1 is [3, 10, 4], with the special weight on
      // 12 and 10 and 1.0 on 3 and 4
      foreach (specials[k]) begin
        for (int out_bf16 = 0; out_bf16 < 2; out_bf16++) begin
          lens = '{1, 3};
          rows = '{12, 3, 10, 4};
          weights = '{specials[k], 32'h3F80_0000, specials[k], 32'h3F80_0000};
          weighted_job(0, 0, out_bf16, lens, rows, weights, desc);
          what = $sformatf("FP32 slot, weight %h on zero rows, %s output", specials[k], out_bf16 ? "BF16" : "FP32");
          post_job(desc);
          rule_bag(desc, 0, out_nan(desc), what);
          rule_bag(desc, 1, out_nan(desc), what);
          jobs.push_back(desc);
          names.push_back(what);
        end
      end

      // Negative finite weights on zero rows, alone and beside rows in bounds
      for (int out_bf16 = 0; out_bf16 < 2; out_bf16++) begin
        lens = '{1, 3, 2};
        rows = '{12, 3, 10, 4, 10, 11};
        weights = '{32'hC020_0000, 32'h3F80_0000, 32'hBF80_0000, 32'h3F80_0000, 32'h8000_0001, 32'hFF7F_FFFF};
        weighted_job(0, 0, out_bf16, lens, rows, weights, desc);
        what = $sformatf("FP32 slot, negative finite weights on zero rows, %s output", out_bf16 ? "BF16" : "FP32");
        post_job(desc);
        rule_bag(desc, 0, 32'd0, what);
        rule_bag(desc, 2, 32'd0, what);
        jobs.push_back(desc);
        names.push_back(what);
      end

      // Dimension 512 with the special weight on a zero row in partials 0, 1 and 2, then bags
      // with finite weights only
      for (int s = 1; s < 3; s++) begin
        foreach (specials[k]) begin
          lens = '{1, 3, 7, 3, 2};
          rows = '{12, 3, 10, 4, 10, 11, 12, 13, 14, 15, 16, 5, 6, 11, 11, 13};
          weights = '{specials[k], 32'h3F80_0000, specials[k], 32'h3F80_0000,
                      32'h3F00_0000, 32'hBF80_0000, 32'h4000_0000, 32'h8000_0000, 32'h4040_0000, 32'hC000_0000,
                      specials[k], 32'h3F80_0000, 32'h4000_0000, 32'hC080_0000, 32'hBFC0_0000, 32'h40E0_0000};
          weighted_job(0, s, k % 2, lens, rows, weights, desc);
          what = $sformatf("%s slot at dimension 512, weight %h on zero rows, %s output",
                           s == 1 ? "FP16" : "BF16", specials[k], k % 2 ? "BF16" : "FP32");
          post_job(desc);
          for (int b = 0; b < 3; b++) rule_bag(desc, b, out_nan(desc), what);
          rule_bag(desc, 4, 32'd0, what);
          jobs.push_back(desc);
          names.push_back(what);
        end
      end

      // Mean and max with zero rows in every slot, both outputs
      for (int s = 0; s < 3; s++) begin
        for (int m = 0; m < 4; m++) begin
          mode = m < 2 ? MODE_MEAN : MODE_MAX;
          lens = '{1, 2, 2, 2, 2, 5};
          rows = '{12, 10, 11, ZW_NEG_ZERO_ROW, 10, 10, ZW_NEG_ZERO_ROW, ZW_MINUS_ONE_ROW, 12,
                   12, ZW_MINUS_ONE_ROW, 13, ZW_MINUS_ONE_ROW, 14};
          build_job(0, s, mode, 1'b0, 1'b0, m % 2, lens, rows, desc);
          what = $sformatf("%s on slot %0d with zero rows, %s output", mode == MODE_MEAN ? "mean" : "max", s,
                           m % 2 ? "BF16" : "FP32");
          post_job(desc);
          bags = mode == MODE_MEAN ? 4 : 6;
          for (int b = 0; b < int'(bags); b++) rule_bag(desc, b, 32'd0, what);
          jobs.push_back(desc);
          names.push_back(what);
        end
      end

      // Every output against the model, all reported before the test fails
      wait_idle();
      bad_jobs = 0;
      foreach (jobs[j]) begin
        bad = compare_bags(jobs[j], names[j]);
        if (bad != 0) bad_jobs++;
      end
      if (bad_jobs != 0) $fatal(1, "tb: %0d of %0d jobs differ from the model", bad_jobs, jobs.size());
      $display("tb: %0d jobs with zero rows match the model", jobs.size());
      check_all();
    endtask

    // Slot extents at the top of the address space

    // A slot register write whose outcome the rules give. The model must agree with the rules,
    // and the register must then read as the model holds it. Wait states are not checked. A
    // write that the block takes against the rules is counted, and is either written back to
    // its old value or left in place so that what the block then reads can be seen.
    task slot_rule_write(input logic [15:0] addr, input logic [31:0] value, input bit refused, input string what,
                         inout int unsigned failures, input logic [3:0] strb = 4'hF, input bit restore = 1'b1);
      logic [31:0] rdata;
      logic [31:0] previous;
      logic [31:0] current;
      logic [31:0] model;
      logic err;
      int expected;
      read_reg(addr, previous);
      expected = emp_model_apb_write(32'(addr), value, 32'(strb), 32'(PRIV));
      if (expected != int'(refused))
        $fatal(1, "tb: %s: the model gives PSLVERR %0d, the rules %0d", what, expected, refused);
      apb_xfer(1'b1, addr, value, strb, PRIV, rdata, err);
      read_reg(addr, current);
      model = emp_model_apb_read(32'(addr));
      if (err !== refused || current !== model) begin
        $display("tb: FAIL %s: write %h = %h strobes %b gave PSLVERR %0d, rules %0d; reads %h, was %h, model %h",
                 what, addr, value, strb, err, refused, current, previous, model);
        failures++;
        if (!err && restore) begin
          apb_xfer(1'b1, addr, previous, 4'hF, PRIV, rdata, err);
          if (err) $fatal(1, "tb: %s: writing back %h to %h refused", what, previous, addr);
          return;
        end
      end else begin
        $display("tb: %s: %s, reads %h", what, refused ? "refused" : "accepted", current);
      end
      if (!err) begin
        shadow[32'(addr)] = (sh(32'(addr)) & ~strobe_mask(strb)) | (value & strobe_mask(strb));
        update_permissions();
      end
    endtask

    // Base, rows and stride of a slot as the model holds them, for row addresses
    function void slot_from_model(input int d, input int s);
      logic [31:0] high;
      high = emp_model_apb_read(32'(sreg(d, s, SREG_BASE_HI)));
      slots[d][s].base = {high[15:0], 32'(emp_model_apb_read(32'(sreg(d, s, SREG_BASE_LO))))};
      slots[d][s].rows = emp_model_apb_read(32'(sreg(d, s, SREG_ROWS)));
      slots[d][s].stride = emp_model_apb_read(32'(sreg(d, s, SREG_STRIDE)));
    endfunction

    // Row reads of a domain from log_start on, that is its reads outside its windows, must be
    // exactly the bursts of the in-bounds rows named. Returns the number of differences.
    function int unsigned check_row_reads(input int d, input int s, input longint indices[$], input int log_start,
                                          input string what);
      int unsigned expected [logic [63:0]];
      logic [63:0] key;
      bit in_window;
      int unsigned bad;
      bad = 0;
      foreach (indices[i])
        if (indices[i] >= 0 && indices[i] < longint'(slots[d][s].rows)) expect_row_bursts(d, s, indices[i], expected);
      for (int i = log_start; i < mem.rlog_id.size(); i++) begin
        if (int'(mem.rlog_id[i][AXI_ID_W-1:AXI_SUB_W]) != d) continue;
        in_window = 1'b0;
        for (int w = 0; w < WINDOWS_PER_DOMAIN; w++)
          if ({1'b0, mem.rlog_addr[i]} >= mem.win_lo[d][w] && {1'b0, mem.rlog_addr[i]} < mem.win_hi[d][w])
            in_window = 1'b1;
        if (in_window) continue;
        key = burst_key(mem.rlog_addr[i], mem.rlog_beats[i]);
        if (expected.exists(key) && expected[key] != 0) begin
          expected[key]--;
        end else begin
          $display("tb: %s: domain %0d read %0d beats at %h, no row of the job", what, d, mem.rlog_beats[i],
                   mem.rlog_addr[i]);
          bad++;
        end
      end
      foreach (expected[k])
        if (expected[k] != 0) begin
          $display("tb: %s: row burst of %0d beats at %h not read", what, k[15:0], k[63:16]);
          bad++;
        end
      return bad;
    endfunction

    localparam logic [31:0] EXTENT_CFG_FP32 = (32'd1 << SLOT_CFG_VALID_BIT) | (32'(FMT_FP32) << SLOT_CFG_FMT_LSB) |
                                              32'd16;
    localparam logic [31:0] EXTENT_CFG_UPDATE = (32'd1 << SLOT_CFG_UPDATE_BIT) | (32'd1 << SLOT_CFG_STATE_BIT);

    // A write to SLOT_BASE_LO, SLOT_BASE_HI, SLOT_ROWS or SLOT_STRIDE of a slot with VALID set
    // is refused when the slot would then fail a rule of a SLOT_CFG write with VALID: an extent
    // ending above 2^48, zero rows, zero stride, or an UPDATE stride below the row and its state
    // word. A refused write changes nothing, and writes to a slot without VALID are taken
    // unchecked. Cases A and B move an extent past 2^48 so that row addresses formed modulo 2^48
    // would land at the bottom of memory. Their jobs then run on the unchanged slots, and every
    // row read must be a row of the slot.
    task test_slot_extent();
      desc_t desc;
      desc_t jobs[$];
      int unsigned lens[$];
      longint rows[$];
      longint named [2][$];
      int unsigned failures;
      int unsigned bad;
      byte unsigned data[$];
      int log_start;

      for (int d = 0; d < 4; d++) setup_domain(d);
      failures = 0;

      // Rows of a valid FP32 slot of 64-byte rows whose extent starts 64 KB below 2^48
      setup_slot(2, 0, 20, 64, 16, FMT_FP32, 1'b0, 1'b0, 48'hFFFF_FFFF_0000);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'd1024, 1'b0, "1024 rows, extent ending at 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'd1025, 1'b1, "1025 rows, 64 bytes past 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'd0, 1'b1, "zero rows on a valid slot", failures);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'hFFFF_FFFF, 1'b1, "2^32 - 1 rows", failures);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'h0000_0014, 1'b1, "rows byte 0 of 0x14, merged 1044", failures,
                      4'b0001);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'h0000_0300, 1'b0, "rows byte 1 of 0x03, merged 768", failures,
                      4'b0010);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'h0000_0000, 1'b1, "rows byte 1 of 0x00, merged zero", failures,
                      4'b0010);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'hFFFF_FF14, 1'b0, "rows byte 0 of 0x14, merged 788", failures,
                      4'b0001);

      // Stride of the same slot at 17 rows
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'd17, 1'b0, "17 rows", failures);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'd4092, 1'b0, "stride 4092, extent ending at 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'd4096, 1'b1, "stride 4096, 64 bytes past 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'd0, 1'b1, "zero stride on a valid slot", failures);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'h0010_0000, 1'b1, "stride field zero under bit 20", failures);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'h000F_FFFC, 1'b1, "largest stride", failures);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'h0000_0040, 1'b0, "stride byte 0 of 0x40, merged 3904", failures,
                      4'b0001);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'h0000_1000, 1'b1, "stride byte 1 of 0x10, merged 4160", failures,
                      4'b0010);
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'h0000_0000, 1'b1, "stride bytes 0 and 1 of zero", failures, 4'b0011);

      // Base, high half first and low half first, 20 rows of stride 64 (1,280 bytes)
      slot_rule_write(sreg(2, 0, SREG_STRIDE), 32'd64, 1'b0, "stride 64", failures);
      slot_rule_write(sreg(2, 0, SREG_ROWS), 32'd20, 1'b0, "20 rows", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_LO), 32'h0000_0000, 1'b0, "base 0xFFFF_0000_0000", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'h0000_0010, 1'b0, "base 0x10_0000_0000", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'h0000_FFFF, 1'b0, "base high half 0xFFFF", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_LO), 32'hFFFF_FB00, 1'b0, "base low half, extent ending at 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_LO), 32'hFFFF_FB40, 1'b1, "base low half, 64 bytes past 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'h0000_0010, 1'b0, "base high half 0x10", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_LO), 32'hFFFF_FD80, 1'b0, "base 0x10_FFFF_FD80", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'h0000_FFFF, 1'b1, "base high half, 640 bytes past 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'h0000_00FF, 1'b0, "base high half 0xFF", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'h0000_FF00, 1'b1, "base high byte 1 of 0xFF, 640 bytes past 2^48",
                      failures, 4'b0010);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'hFFFF_0000, 1'b0, "base high reserved bytes", failures, 4'b1100);
      slot_rule_write(sreg(2, 0, SREG_BASE_LO), 32'hFFFF_FB00, 1'b0, "base 0xFF_FFFF_FB00", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_HI), 32'h0000_FFFF, 1'b0, "base high half, extent ending at 2^48", failures);
      slot_rule_write(sreg(2, 0, SREG_BASE_LO), 32'h0000_FD00, 1'b1, "base low byte 1 of 0xFD, 512 bytes past 2^48",
                      failures, 4'b0010);
      slot_rule_write(sreg(2, 0, SREG_BASE_LO), 32'h0000_F000, 1'b0, "base low byte 1 of 0xF0", failures, 4'b0010);

      // A stride whose extent end wraps modulo 2^48 to 0x180040
      setup_slot(2, 3, 32'h0002_0004, 64, 16, FMT_FP32, 1'b0, 1'b0, 48'hFFF0_0000_0000);
      slot_rule_write(sreg(2, 3, SREG_STRIDE), 32'h0008_0000, 1'b1, "stride 0x80000 on 0x20004 rows, end wrapping",
                      failures);

      // UPDATE slots: FP32 with STATE (68 bytes a row), and BF16 without (64 bytes)
      setup_slot(2, 1, 16, 128, 16, FMT_FP32, 1'b0, 1'b0, '0, 1'b0, 1'b1, 1'b1);
      slot_rule_write(sreg(2, 1, SREG_STRIDE), 32'd64, 1'b1, "UPDATE stride 64, no room for the state word", failures);
      slot_rule_write(sreg(2, 1, SREG_STRIDE), 32'd68, 1'b0, "UPDATE stride 68, row and state word", failures);
      slot_rule_write(sreg(2, 1, SREG_STRIDE), 32'h0000_0040, 1'b1, "UPDATE stride byte 0 of 0x40", failures, 4'b0001);
      slot_rule_write(sreg(2, 1, SREG_BASE_LO), 32'hFFFF_0000, 1'b0, "UPDATE base low half", failures);
      slot_rule_write(sreg(2, 1, SREG_BASE_HI), 32'h0000_FFFF, 1'b0, "UPDATE base 0xFFFF_FFFF_0000", failures);
      slot_rule_write(sreg(2, 1, SREG_ROWS), 32'd2, 1'b0, "UPDATE 2 rows", failures);
      slot_rule_write(sreg(2, 1, SREG_STRIDE), 32'd65468, 1'b0, "UPDATE stride 65468, state word ending at 2^48",
                      failures);
      slot_rule_write(sreg(2, 1, SREG_STRIDE), 32'd65472, 1'b1, "UPDATE stride 65472, state word past 2^48", failures);
      setup_slot(2, 2, 16, 64, 32, FMT_BF16, 1'b0, 1'b0, '0, 1'b0, 1'b1, 1'b0);
      slot_rule_write(sreg(2, 2, SREG_STRIDE), 32'd60, 1'b1, "UPDATE stride 60 below 64-byte rows", failures);
      slot_rule_write(sreg(2, 2, SREG_ROWS), 32'd0, 1'b1, "UPDATE zero rows", failures);

      // Without VALID nothing is checked until SLOT_CFG sets it
      slot_rule_write(sreg(3, 0, SREG_BASE_HI), 32'h0000_FFFF, 1'b0, "invalid slot, base high half", failures);
      slot_rule_write(sreg(3, 0, SREG_BASE_LO), 32'hFFFF_FFC0, 1'b0, "invalid slot, base 64 below 2^48", failures);
      slot_rule_write(sreg(3, 0, SREG_ROWS), 32'h0010_0000, 1'b0, "invalid slot, 0x100000 rows", failures);
      slot_rule_write(sreg(3, 0, SREG_STRIDE), 32'h0008_0000, 1'b0, "invalid slot, stride 0x80000", failures);
      slot_rule_write(sreg(3, 0, SREG_CFG), EXTENT_CFG_FP32, 1'b1, "VALID with the extent past 2^48", failures);
      slot_rule_write(sreg(3, 0, SREG_ROWS), 32'd0, 1'b0, "invalid slot, zero rows", failures);
      slot_rule_write(sreg(3, 0, SREG_STRIDE), 32'd0, 1'b0, "invalid slot, zero stride", failures);
      slot_rule_write(sreg(3, 0, SREG_CFG), (EXTENT_CFG_FP32 & ~(32'd1 << SLOT_CFG_VALID_BIT)) | EXTENT_CFG_UPDATE,
                      1'b0, "UPDATE and STATE without VALID", failures);
      slot_rule_write(sreg(3, 0, SREG_ROWS), 32'd1, 1'b0, "invalid slot, one row", failures);
      slot_rule_write(sreg(3, 0, SREG_STRIDE), 32'd4, 1'b0, "invalid UPDATE slot, stride 4", failures);
      slot_rule_write(sreg(3, 0, SREG_BASE_LO), 32'hFFFF_FF40, 1'b0, "invalid slot, base 192 below 2^48", failures);
      slot_rule_write(sreg(3, 0, SREG_CFG), EXTENT_CFG_FP32 | EXTENT_CFG_UPDATE, 1'b1, "VALID UPDATE with stride 4",
                      failures);
      slot_rule_write(sreg(3, 0, SREG_STRIDE), 32'd68, 1'b0, "invalid UPDATE slot, stride 68", failures);
      slot_rule_write(sreg(3, 0, SREG_BASE_LO), 32'hFFFF_FFC0, 1'b0, "invalid slot, base 64 below 2^48", failures);
      slot_rule_write(sreg(3, 0, SREG_CFG), EXTENT_CFG_FP32 | EXTENT_CFG_UPDATE, 1'b1,
                      "VALID UPDATE, row ending at 2^48 and state word past it", failures);
      slot_rule_write(sreg(3, 0, SREG_BASE_LO), 32'hFFFF_FF80, 1'b0, "invalid slot, base 128 below 2^48", failures);
      slot_rule_write(sreg(3, 0, SREG_CFG), EXTENT_CFG_FP32 | EXTENT_CFG_UPDATE, 1'b0,
                      "VALID UPDATE, state word below 2^48", failures);
      slot_rule_write(sreg(3, 0, SREG_ROWS), 32'd0, 1'b1, "valid slot, zero rows", failures);
      slot_rule_write(sreg(3, 0, SREG_ROWS), 32'd2, 1'b1, "valid slot, 2 rows past 2^48", failures);
      slot_rule_write(sreg(3, 0, SREG_CFG), 32'd0, 1'b0, "VALID cleared", failures);
      slot_rule_write(sreg(3, 0, SREG_ROWS), 32'd0, 1'b0, "invalid again, zero rows", failures);

      // Case A: the low half of the base would carry the extent 640 bytes past 2^48
      setup_slot(0, 0, 20, 64, 16, FMT_FP32, 1'b0, 1'b0, 48'h0010_0000_0000);
      slot_rule_write(sreg(0, 0, SREG_BASE_HI), 32'h0000_FFFF, 1'b0, "case A: base 0xFFFF_0000_0000", failures, 4'hF,
                      1'b0);
      slot_rule_write(sreg(0, 0, SREG_BASE_LO), 32'hFFFF_FD80, 1'b1, "case A: base low half, 640 bytes past 2^48",
                      failures, 4'hF, 1'b0);
      slot_from_model(0, 0);
      for (int r = 0; r < 20; r++) begin
        data.delete();
        rand_row(data, FMT_FP32, 16, 1'b0);
        write_row(0, 0, r, data);
      end

      // Case B: 0x100000 rows of stride 0x80000 would end past 2^48, and index 0x20003 would
      // read 0x180000
      setup_slot(1, 0, 16, 32'h0008_0000, 16, FMT_FP32, 1'b1, 1'b0, 48'hFFF0_0000_0000);
      slot_rule_write(sreg(1, 0, SREG_ROWS), 32'h0010_0000, 1'b1, "case B: 0x100000 rows past 2^48", failures, 4'hF,
                      1'b0);
      slot_from_model(1, 0);
      if (failures != 0) $display("tb: %0d slot register writes against the rules; the jobs run next", failures);

      // The jobs, with every read logged
      setup_queue(0, 0, 3, 1'b0);
      setup_queue(1, 1, 3, 1'b0);
      mem.read_log = 1'b1;
      log_start = mem.rlog_id.size();
      lens = '{1};
      rows = '{15};
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      named[0] = rows;
      lens = '{2, 1};
      rows = '{0, 19, 15};
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      named[0] = {named[0], rows};
      lens = '{1, 1};
      rows = '{32'h0002_0003, 3};
      build_job(1, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      post_job(desc);
      named[1] = rows;
      wait_idle();
      bad = check_row_reads(0, 0, named[0], log_start, "case A") + check_row_reads(1, 0, named[1], log_start, "case B");
      if (failures != 0 || bad != 0)
        $fatal(1, "tb: %0d slot register writes against the rules, %0d row reads wrong", failures, bad);
      check_all();
    endtask
