// Directed tests of descriptor ranges and offsets, included in the environment class

    // Small helpers

    function void model_last_job(input int q, output int unsigned code, output int unsigned bag);
      longint unsigned cpl_addr;
      longint unsigned out_addr;
      int unsigned bag_bytes;
      int unsigned num_bags;
      int unsigned n;
      n = 0;
      while (emp_model_job(q, n, cpl_addr, out_addr, bag_bytes, num_bags, code, bag) != 0) n++;
      if (n == 0) $fatal(1, "tb: the model ran no job of queue %0d", q);
      void'(emp_model_job(q, n - 1, cpl_addr, out_addr, bag_bytes, num_bags, code, bag));
    endfunction

    // Posts a job whose code (and BAG, unless negative) the test states from the rules, and
    // checks that the model agrees
    task post_expect(input desc_t desc, input int unsigned code, input string what, input int bag = -1);
      int unsigned model_code;
      int unsigned model_bag;
      post_job(desc);
      model_last_job(desc.q, model_code, model_bag);
      if (model_code != code || (bag >= 0 && model_bag != bag))
        $fatal(1, "tb: %s: the model gives code %h BAG %0d, the rules %h BAG %0d", what, model_code, model_bag, code,
               bag);
      $display("tb: queue %0d %s, code %h", desc.q, what, code);
    endtask

    function void copy_bytes(input logic [47:0] from, input logic [47:0] to, input longint unsigned bytes);
      byte unsigned data[$];
      for (longint unsigned i = 0; i < bytes; i++) data.push_back(tb_byte(from + 48'(i)));
      mem_write_bytes(to, data);
    endfunction

    // Moves the output of a built job to a new address, with fresh guard bytes below and above
    // it as far as the address space goes
    function void move_output(inout desc_t desc, input logic [47:0] to);
      longint unsigned bytes;
      longint unsigned above;
      bytes = out_bytes_of(desc);
      above = 49'h1_0000_0000_0000 - (49'(to) + 49'(bytes));
      if (above > GUARD_BYTES) above = GUARD_BYTES;
      mem_fill_random(to - GUARD_BYTES, 32'(GUARD_BYTES + bytes + above));
      watch_region(to - GUARD_BYTES, 32'(GUARD_BYTES + bytes + above));
      desc.out_addr = 64'(to);
    endfunction

    function void move_offsets(inout desc_t desc, input logic [47:0] to);
      copy_bytes(48'(desc.offset_addr), to, 64'(desc.num_bags + 1) * (desc.off64 ? 8 : 4));
      desc.offset_addr = 64'(to);
    endfunction

    function void move_indices(inout desc_t desc, input logic [47:0] to);
      copy_bytes(48'(desc.index_addr), to, 64'(desc.num_indices) * (desc.idx64 ? 8 : 4));
      desc.index_addr = 64'(to);
    endfunction

    function void move_weights(inout desc_t desc, input logic [47:0] to);
      copy_bytes(48'(desc.weight_addr), to, 64'(desc.num_indices) * 4);
      desc.weight_addr = 64'(to);
    endfunction

    task set_window(input int d, input int w, input logic [47:0] base, input logic [47:0] size);
      apb_write(wreg(d, w, WREG_BASE_LO), base[31:0]);
      apb_write(wreg(d, w, WREG_BASE_HI), 32'(base[47:32]));
      apb_write(wreg(d, w, WREG_SIZE_LO), size[31:0]);
      apb_write(wreg(d, w, WREG_SIZE_HI), 32'(size[47:32]));
    endtask

    // Descriptor ranges

    // A window that ends at 2^48, and one of 64 GB
    localparam logic [47:0] TOP_BASE = 48'hFFFF_FFF0_0000;
    localparam logic [47:0] TOP_SIZE = 48'h0000_0010_0000;
    localparam logic [47:0] HUGE_BASE = 48'h4000_0000_0000;
    localparam logic [47:0] HUGE_SIZE = 48'h0010_0000_0000;

    // Range checks where a narrow sum or product would pass a refused job: output sizes of 2^32
    // bytes and more, a window that ends at 2^48, windows that meet, and the ranges that an empty
    // index array skips. Each code comes from the rules of the check and must match the model.
    task test_desc_range();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      logic [47:0] win0_end [NUM_DOMAINS];
      logic [47:0] win1_end;
      logic [47:0] adjacent;
      byte unsigned data[$];

      for (int d = 0; d < 4; d++) begin
        setup_domain(d);
        win0_end[d] = WIN0_BASE + 48'(d) * WIN0_SIZE + WIN0_SIZE;
      end
      win1_end = WIN1_BASE + WIN1_SIZE;

      // Domain 1 gets a 64 GB second window, domain 2 one that ends at 2^48, and domain 3 one
      // that starts where its first window ends
      set_window(1, 1, HUGE_BASE, HUGE_SIZE);
      set_window(2, 1, TOP_BASE, TOP_SIZE);
      adjacent = win0_end[3];
      set_window(3, 1, adjacent, 48'h0000_0010_0000);

      setup_slot(0, 0, 16, 2048, 512, FMT_FP32);
      setup_slot(0, 1, 32, 16, 8, FMT_BF16);
      setup_slot(1, 0, 16, 2048, 512, FMT_FP32);
      setup_slot(1, 1, 32, 32, 8, FMT_FP32);
      setup_slot(2, 0, 32, 16, 8, FMT_BF16);
      setup_slot(3, 0, 32, 32, 8, FMT_FP32);
      for (int q = 0; q < 4; q++) setup_queue(q, q, 5);

      // Output sizes past 32 bits. The offsets sit at the window base so that only the output
      // range can fail.
      lens = '{0};
      rows.delete();
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.offset_addr = 64'(WIN0_BASE);
      desc.num_bags = 32'h0020_0000;
      post_expect(desc, CODE_BAD_RANGE, "2^21 bags of 2 KB, output of exactly 2^32 bytes");
      desc.num_bags = 32'h0020_0001;
      post_expect(desc, CODE_BAD_RANGE, "2^21 + 1 bags of 2 KB, 2 KB past 2^32");
      desc.out_bf16 = 1'b1;
      post_expect(desc, CODE_BAD_RANGE, "2^21 + 1 BF16 bags of 1 KB, 1 KB past 2^31");
      desc.out_bf16 = 1'b0;

      // A full index count overruns the window
      lens = '{1, 2};
      rows = '{3, 4, 5};
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.num_indices = 32'h00FF_FFFF;
      post_expect(desc, CODE_BAD_RANGE, "2^24 - 1 int32 indices in a 16 MB window");

      // An empty index array skips the index and weight ranges but not their alignment
      lens = '{0, 0, 0};
      rows.delete();
      build_job(0, 1, MODE_WSUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.index_addr = 64'h40;
      desc.weight_addr = 64'h80;
      post_expect(desc, CODE_OK, "no indices, index and weight arrays outside every window");
      build_job(0, 1, MODE_SUM, 1'b1, 1'b0, 1'b0, lens, rows, desc);
      desc.index_addr = 64'h44;
      post_expect(desc, CODE_BAD_ALIGN, "no indices, int64 index array on a 4-byte boundary");
      build_job(0, 1, MODE_WSUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.weight_addr = 64'h82;
      post_expect(desc, CODE_BAD_ALIGN, "no indices, weighted sum with a weight array on a 2-byte boundary");
      lens = '{2};
      rows = '{6, 7};
      build_job(0, 1, MODE_MAX, 1'b0, 1'b0, 1'b1, lens, rows, desc);
      desc.weight_addr = 64'h0000_FFFF_FFFF_FFF2;
      post_expect(desc, CODE_OK, "max pooling ignores a stray weight address");

      // Several failing checks, the first in order wins
      lens = '{1};
      rows = '{2};
      build_job(0, 3, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.rsvd0 = 32'h1;
      post_expect(desc, CODE_BAD_SLOT, "invalid slot and a reserved field");
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.rsvd1 = 64'h1;
      desc.num_bags = 0;
      post_expect(desc, CODE_BAD_FIELD, "reserved field and no bags");
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.num_bags = 32'h0100_0000;
      desc.out_addr = desc.out_addr + 4;
      post_expect(desc, CODE_BAD_COUNT, "2^24 bags and a misaligned output");
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.out_addr = 64'h4;
      post_expect(desc, CODE_BAD_ALIGN, "misaligned output outside every window");

      // Offsets that end exactly at the end of window 1, and one entry further
      lens = '{2, 1, 3};
      rows = '{1, 2, 3, 4, 5, 6};
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      move_offsets(desc, win1_end - 48'd16);
      post_expect(desc, CODE_OK, "offsets ending at the end of window 1");
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.offset_addr = 64'(win1_end - 48'd12);
      post_expect(desc, CODE_BAD_RANGE, "offsets 4 bytes past the end of window 1");
      check_all();

      // Domain 1: an output of 2^35 - 2 KB, 16 bytes too long for the 64 GB window
      lens = '{0};
      rows.delete();
      build_job(1, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.offset_addr = 64'(HUGE_BASE);
      desc.num_bags = 32'h00FF_FFFF;
      desc.out_addr = 64'(HUGE_BASE + HUGE_SIZE) - 64'(desc.num_bags) * 2048 + 16;
      post_expect(desc, CODE_BAD_RANGE, "2^24 - 1 bags of 2 KB, 16 bytes past the window");

      // 2^24 - 1 int64 indices that end at the window end are accepted, and only the one that a
      // bag consumes is read. Eight bytes further they are refused.
      lens = '{1};
      rows = '{9};
      build_job(1, 1, MODE_SUM, 1'b1, 1'b0, 1'b0, lens, rows, desc);
      desc.num_indices = 32'h00FF_FFFF;
      data.delete();
      push32(data, 32'h00FF_FFFE);
      push32(data, 32'h00FF_FFFF);
      mem_write_bytes(48'(desc.offset_addr), data);
      data.delete();
      push64(data, 64'd9);
      mem_write_bytes(HUGE_BASE + HUGE_SIZE - 48'd8, data);
      desc.index_addr = 64'(HUGE_BASE + HUGE_SIZE) - 64'(desc.num_indices) * 8;
      post_expect(desc, CODE_OK, "2^24 - 1 int64 indices ending at the window end, last one consumed");
      desc.index_addr = desc.index_addr + 8;
      post_expect(desc, CODE_BAD_RANGE, "2^24 - 1 int64 indices 8 bytes past the window end");
      check_all();

      // Domain 2: arrays and an output at the very top of the address space
      lens = '{2, 0, 3};
      rows = '{1, 30, 2, 3, 31};
      build_job(2, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      move_output(desc, TOP_BASE + TOP_SIZE - 48'(out_bytes_of(desc)));
      move_indices(desc, TOP_BASE + TOP_SIZE - 48'd1024);
      move_offsets(desc, TOP_BASE + TOP_SIZE - 48'd2048);
      post_expect(desc, CODE_OK, "output ending at 2^48");
      check_all();
      build_job(2, 0, MODE_MEAN, 1'b0, 1'b1, 1'b1, lens, rows, desc);
      move_offsets(desc, TOP_BASE + TOP_SIZE - 48'd32);
      post_expect(desc, CODE_OK, "int64 offsets ending at 2^48");
      check_all();
      build_job(2, 0, MODE_WSUM, 1'b1, 1'b0, 1'b0, lens, rows, desc);
      move_indices(desc, TOP_BASE + TOP_SIZE - 48'd40);
      move_weights(desc, TOP_BASE + TOP_SIZE - 48'd128);
      post_expect(desc, CODE_OK, "int64 indices ending at 2^48");
      build_job(2, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.out_addr = 64'(TOP_BASE + TOP_SIZE - 48'd64);
      post_expect(desc, CODE_BAD_RANGE, "output running 32 bytes past 2^48");
      check_all();

      // Domain 3: ranges across the seam of two windows that meet are refused, ranges that end
      // or start at it are accepted
      lens = '{1, 2};
      rows = '{4, 5, 6};
      build_job(3, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      desc.out_addr = 64'(adjacent - 48'd32);
      post_expect(desc, CODE_BAD_RANGE, "output across the seam of two windows");
      build_job(3, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      move_indices(desc, adjacent - 48'd8);
      post_expect(desc, CODE_BAD_RANGE, "indices across the seam of two windows");
      build_job(3, 0, MODE_SUM, 1'b0, 1'b0, 1'b1, lens, rows, desc);
      move_output(desc, adjacent - 48'(out_bytes_of(desc)));
      post_expect(desc, CODE_OK, "output ending at the seam");
      build_job(3, 0, MODE_WSUM, 1'b0, 1'b1, 1'b0, lens, rows, desc);
      move_output(desc, adjacent + 48'd128);
      move_offsets(desc, adjacent);
      move_weights(desc, adjacent + 48'h0010_0000 - 48'd12);
      post_expect(desc, CODE_OK, "offsets starting at the seam, weights ending at the window end");
      check_all();
    endtask

    // Offsets

    // Replaces the offsets of a built job, in its own offset width
    function void write_offsets(input desc_t desc, input longint values[$]);
      byte unsigned data[$];
      if (values.size() != desc.num_bags + 1) $fatal(1, "tb: %0d offsets for %0d bags", values.size(), desc.num_bags);
      foreach (values[i]) begin
        if (desc.off64) push64(data, 64'(values[i]));
        else push32(data, 32'(values[i]));
      end
      mem_write_bytes(48'(desc.offset_addr), data);
    endfunction

    // Bag bounds at the edges of the offset rules. A negative int32 offset is sign-extended and
    // counts as larger than any legal value, and int64 offsets are compared in full, so neither
    // may be cut to the width of NUM_INDICES.
    task test_offset_edges();
      desc_t desc;
      int unsigned lens[$];
      longint rows[$];
      longint offsets[$];
      setup_domain(0);
      setup_slot(0, 0, 40, 32, 16, FMT_BF16);
      setup_slot(0, 1, 40, 32, 8, FMT_FP32);
      setup_queue(0, 0, 5, 1'b1);
      setup_queue(1, 0, 4, 1'b0);
      rows = '{5, 6, 7};

      // int32
      lens = '{3};
      build_job(0, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{-1, 2};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int32 offsets -1 and 2", 0);
      lens = '{1, 1, 1};
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{0, 2, 32'h8000_0000, 3};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int32 offset 0x80000000 closing the second bag", 1);
      build_job(0, 1, MODE_MAX, 1'b0, 1'b0, 1'b1, lens, rows, desc);
      offsets = '{0, 1, 4, 3};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "offset one past NUM_INDICES", 1);
      build_job(0, 0, MODE_MEAN, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{0, 3, 3, 3};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_OK, "empty bags at NUM_INDICES");

      // int64
      lens = '{3};
      build_job(0, 0, MODE_SUM, 1'b0, 1'b1, 1'b0, lens, rows, desc);
      offsets = '{0, 64'h1_0000_0001};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int64 offset 2^32 + 1", 0);
      build_job(0, 1, MODE_SUM, 1'b1, 1'b1, 1'b0, lens, rows, desc);
      offsets = '{64'h1_0000_0000, 64'h1_0000_0002};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int64 offsets 2^32 and 2^32 + 2", 0);
      lens = '{1, 1, 1};
      build_job(0, 0, MODE_WSUM, 1'b0, 1'b1, 1'b1, lens, rows, desc);
      offsets = '{1, 2, 64'h8000_0000_0000_0002, 3};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int64 offset with bit 63 set closing the second bag", 1);

      // The earlier position wins: an out-of-bounds index in bag 1 before offsets that run
      // backwards in bag 2
      lens = '{1, 1, 1};
      rows = '{5, 40, 7};
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{0, 1, 3, 2};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_INDEX_OOB, "out-of-bounds index in bag 1, backward offsets in bag 2", 1);

      // The zero policy changes nothing about offsets
      lens = '{3};
      rows = '{5, 6, 7};
      build_job(1, 0, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{32'h7FFF_FFFF, 32'h7FFF_FFFF};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int32 offsets 0x7FFFFFFF under the zero policy", 0);

      // No indices at all
      lens = '{0, 0};
      rows.delete();
      build_job(1, 1, MODE_SUM, 1'b0, 1'b1, 1'b0, lens, rows, desc);
      post_expect(desc, CODE_OK, "two empty bags and no indices");
      lens = '{0};
      build_job(1, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{0, 1};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "a bag of one with no indices", 0);
      check_all();
    endtask
