// Descriptor range, offset, disable and completion order tests, included in the environment class

    // Small helpers

    // Write whose outcome the caller judges. The model does not see it.
    task apb_probe(input logic [15:0] addr, input logic [31:0] data, input logic [2:0] prot, output logic err);
      logic [31:0] rdata;
      apb_xfer(1'b1, addr, data, 4'hF, prot, rdata, err);
    endtask

    task wait_queue_done(input int q);
      logic [31:0] status;
      logic [31:0] count;
      int waits;
      waits = 0;
      forever begin
        read_reg(qreg(q, QREG_STATUS), status);
        read_reg(qreg(q, QREG_CPL_COUNT), count);
        if (!status[QSTATUS_BUSY_BIT] && count == q_posted[q]) break;
        wait_cycles(50);
        waits += 50;
        if (waits > IDLE_TIMEOUT)
          $fatal(1, "tb: queue %0d STATUS %h CPL_COUNT %0d, %0d posted", q, status, count, q_posted[q]);
      end
    endtask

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

      // Arrays running past 2^48, which an end cut to 48 bits would wrap back into the window
      build_job(2, 0, MODE_WSUM, 1'b1, 1'b1, 1'b0, lens, rows, desc);
      desc.index_addr = 64'(TOP_BASE + TOP_SIZE - 48'd16);
      post_expect(desc, CODE_BAD_RANGE, "int64 indices running 24 bytes past 2^48");
      build_job(2, 0, MODE_WSUM, 1'b1, 1'b1, 1'b0, lens, rows, desc);
      desc.offset_addr = 64'(TOP_BASE + TOP_SIZE - 48'd8);
      post_expect(desc, CODE_BAD_RANGE, "int64 offsets running 24 bytes past 2^48");
      build_job(2, 0, MODE_WSUM, 1'b1, 1'b1, 1'b0, lens, rows, desc);
      desc.weight_addr = 64'(TOP_BASE + TOP_SIZE - 48'd8);
      post_expect(desc, CODE_BAD_RANGE, "weights running 12 bytes past 2^48");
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

      // Offsets whose low bits alone would make a legal bag
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{0, 1, 32'h8000_0001, 3};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int32 offset 0x80000001 closing the second bag", 1);
      build_job(0, 1, MODE_SUM, 1'b0, 1'b0, 1'b0, lens, rows, desc);
      offsets = '{0, 1, 32'h0100_0002, 3};
      write_offsets(desc, offsets);
      post_expect(desc, CODE_BAD_OFFSETS, "int32 offset 2^24 + 2 closing the second bag", 1);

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

    // Disable

    // A write of the current value that must be refused while the queue stays BUSY. A STATUS
    // read after the write that still shows BUSY proves the queue was active throughout.
    task freeze_probe(input int q, input logic [15:0] addr, input string name, inout int unsigned hits);
      logic [31:0] status_before;
      logic [31:0] status_after;
      logic err;
      read_reg(qreg(q, QREG_STATUS), status_before);
      if (!status_before[QSTATUS_BUSY_BIT]) return;
      apb_probe(addr, emp_model_apb_read(32'(addr)), PRIV, err);
      read_reg(qreg(q, QREG_STATUS), status_after);
      if (!status_after[QSTATUS_BUSY_BIT]) return;
      if (!err) $fatal(1, "tb: %s write accepted while queue %0d is BUSY with ENABLE clear", name, q);
      hits++;
    endtask

    // ENABLE is cleared with jobs started and descriptors prefetched. Started jobs complete with
    // their own results, no descriptor becomes a job afterwards, the domain stays frozen until
    // BUSY clears, a doorbell is accepted, and the next enable starts afresh at ring slot 0.
    task test_disable_busy();
      desc_t desc;
      desc_t jobs[$];
      int unsigned size;
      int unsigned head0;
      int unsigned started;
      int unsigned posted;
      int unsigned delay;
      int unsigned doorbell;
      int unsigned slot;
      int unsigned found;
      int unsigned hits;
      int unsigned total_started;
      int unsigned total_dropped;
      logic [31:0] value;
      logic [31:0] head;
      logic [31:0] head_before;
      logic [31:0] head_after;
      logic [31:0] count0;
      logic [63:0] cookie;
      logic [31:0] status;
      logic [31:0] bag;
      logic [63:0] m_cookie;
      logic [31:0] m_status;
      logic [31:0] m_bag;
      logic [47:0] ring_end;
      logic err;
      int log_start;
      int waits;
      int errors;

      setup_domain(0);
      setup_domain(1, 2);
      setup_slot(0, 0, 256, 1024, 256, FMT_FP32);
      setup_slot(0, 1, 64, 128, 64, FMT_BF16);
      setup_slot(1, 0, 128, 256, 128, FMT_BF16);
      setup_queue(0, 0, 3);
      setup_queue(4, 1, 4);
      size = 1 << q_log2[0];
      ring_end = q_cpl[0] + 48'(16 * size);
      mem.write_log = 1'b1;
      mem.set_latency(60, 400);
      hits = 0;
      total_started = 0;
      total_dropped = 0;

      for (int round = 0; round < 8; round++) begin
        // Jobs the model sees, now and then enough to wrap the ring, and traffic in domain 1
        for (int i = int'(urand(size + 3)); i > 0; i--) begin
          random_job(0, urand(2), desc, 4, 8);
          post_job(desc);
        end
        for (int i = 0; i < 3; i++) begin
          random_job(4, 0, desc, 6, 12);
          post_job(desc);
        end
        wait_queue_done(0);

        // Jobs the model does not see yet, and ENABLE cleared after a random delay
        read_reg(qreg(0, QREG_CPL_COUNT), count0);
        head0 = q_tail[0];
        log_start = mem.wlog_id.size();
        save_region(q_cpl[0], 16 * size);
        jobs.delete();
        posted = urange(2, size - 1);
        for (int unsigned j = 0; j < posted; j++) begin
          random_job(0, urand(2), desc, 6, 16);
          save_job(desc);
          jobs.push_back(desc);
          post_job(desc, 1'b0);
        end
        ring_doorbell_raw(0);
        case (urand(3))
          0: delay = urand(30);
          1: delay = urange(30, 600);
          default: delay = urange(600, 6000);
        endcase
        wait_cycles(delay);
        read_reg(qreg(0, QREG_HEAD), head_before);
        apb_write_raw(qreg(0, QREG_CTRL), 32'd0);
        read_reg(qreg(0, QREG_HEAD), head_after);
        read_reg(qreg(0, QREG_CTRL), value);
        if (value != 0) $fatal(1, "tb: round %0d CTRL %h after ENABLE was cleared", round, value);

        // Frozen while BUSY, except WEIGHT
        freeze_probe(0, dreg(0, DREG_TAG_MAX), "TAG_MAX", hits);
        freeze_probe(0, sreg(0, 3, SREG_ROWS), "slot 3 ROWS", hits);
        freeze_probe(0, sreg(0, 0, SREG_CFG), "slot 0 CFG", hits);
        freeze_probe(0, wreg(0, 1, WREG_SIZE_LO), "window 1 SIZE_LO", hits);
        freeze_probe(0, qreg(0, QREG_RING_LO), "RING_LO", hits);
        freeze_probe(0, qreg(0, QREG_CPL_LO), "CPL_LO", hits);
        freeze_probe(0, qreg(0, QREG_CFG), "queue CFG", hits);
        apb_write(dreg(0, DREG_WEIGHT), urange(1, 4));

        // A doorbell on the disabled queue is taken and starts nothing
        doorbell = urand(size);
        apb_probe(qreg(0, QREG_TAIL), doorbell, USER, err);
        if (err) $fatal(1, "tb: round %0d doorbell %0d refused on a disabled queue", round, doorbell);
        read_reg(qreg(0, QREG_TAIL), value);
        if (value != doorbell) $fatal(1, "tb: round %0d TAIL reads %0d after doorbell %0d", round, value, doorbell);

        // HEAD stays put until BUSY clears
        waits = 0;
        forever begin
          read_reg(qreg(0, QREG_STATUS), status);
          read_reg(qreg(0, QREG_HEAD), head);
          if (head != head_after)
            $fatal(1, "tb: round %0d HEAD moved from %0d to %0d after ENABLE was cleared", round, head_after, head);
          if (status == 0) break;
          wait_cycles(50);
          waits += 50;
          if (waits > IDLE_TIMEOUT) $fatal(1, "tb: round %0d queue 0 STATUS %h after disable", round, status);
        end
        if (mem.wr_out_q[0] != 0) $fatal(1, "tb: round %0d queue 0 idle with %0d writes in flight", round, mem.wr_out_q[0]);
        started = (head_after - head0) & (size - 1);
        if (started > posted || ((head_before - head0) & (size - 1)) > started)
          $fatal(1, "tb: round %0d HEAD %0d before disable, %0d after, from %0d with %0d posted", round, head_before,
                 head_after, head0, posted);
        $display("tb: round %0d disabled after %0d cycles with %0d of %0d jobs started", round, delay, started, posted);
        total_started += started;
        total_dropped += posted - started;

        // The model runs the started jobs and takes the disable and the doorbell
        void'(emp_model_apb_write(32'(qreg(0, QREG_TAIL)), (head0 + started) & (size - 1), 32'hF, 32'(USER)));
        void'(emp_model_apb_write(32'(qreg(0, QREG_CTRL)), 32'd0, 32'hF, 32'(PRIV)));
        void'(emp_model_apb_write(32'(qreg(0, QREG_TAIL)), doorbell, 32'hF, 32'(USER)));

        // One record write per started job, in ring order, and nothing for the dropped ones
        found = 0;
        for (int i = log_start; i < mem.wlog_id.size(); i++) begin
          if (mem.wlog_id[i] != 6'd0 || mem.wlog_addr[i] < q_cpl[0] || mem.wlog_addr[i] >= ring_end) continue;
          if (found < started && mem.wlog_addr[i] != ((q_cpl[0] + 48'(16 * ((head0 + found) % size))) & ~48'd63))
            $fatal(1, "tb: round %0d record write %0d of queue 0 to %h", round, found, mem.wlog_addr[i]);
          found++;
        end
        if (found != started) $fatal(1, "tb: round %0d queue 0 wrote %0d records for %0d started jobs", round, found, started);
        errors = 0;
        foreach (jobs[j]) begin
          slot = (head0 + j) % size;
          if (j < started) begin
            tb_record(0, slot, cookie, status, bag);
            model_record(0, slot, m_cookie, m_status, m_bag);
            if (cookie !== m_cookie || status !== m_status || bag !== m_bag)
              $fatal(1, "tb: round %0d record of slot %0d is %h %h %h, model %h %h %h", round, slot, cookie, status,
                     bag, m_cookie, m_status, m_bag);
          end else begin
            errors += expect_bytes($sformatf("record %0d", slot), q_cpl[0] + 48'(16 * slot), 16, 1'b0);
            errors += expect_bytes($sformatf("output of dropped job %0d", j), 48'(jobs[j].out_addr) - GUARD_BYTES,
                                   out_bytes_of(jobs[j]) + 2 * GUARD_BYTES, 1'b0);
          end
        end
        if (errors != 0) $fatal(1, "tb: round %0d %0d bytes of dropped jobs were written", round, errors);
        compare_reg(qreg(0, QREG_CPL_COUNT), "CPL_COUNT after disable");
        compare_reg(qreg(0, QREG_TAIL), "TAIL after disable");

        // Nothing is frozen once BUSY clears
        apb_write(dreg(0, DREG_TAG_MAX), 32'd200);
        apb_write(dreg(0, DREG_TAG_MAX), 32'd256);
        apb_write(qreg(0, QREG_CFG), emp_model_apb_read(32'(qreg(0, QREG_CFG))));
        setup_slot(0, 1, 64, 128 + 16 * urand(4), 8 * urange(1, 12), FMT_BF16);

        // A fresh pass from ring slot 0 with PHASE 1
        apb_write(qreg(0, QREG_CTRL), 32'd1 << QCTRL_ENABLE_BIT);
        compare_reg(qreg(0, QREG_HEAD), "HEAD after enable");
        compare_reg(qreg(0, QREG_TAIL), "TAIL after enable");
        compare_reg(qreg(0, QREG_CPL_COUNT), "CPL_COUNT after enable");
        q_tail[0] = 0;
        q_posted[0] = count0 + started;
      end
      $display("tb: %0d jobs started and %0d dropped over 8 disables, %0d frozen writes refused", total_started,
               total_dropped, hits);
      if (total_dropped == 0) $fatal(1, "tb: no disable caught a prefetched or posted descriptor");
      if (hits == 0) $fatal(1, "tb: no write was made while the queue was BUSY");
      check_all();
    endtask

    // Completion order against record responses

    // Record writes of a queue in the write log: how many have their response, how many of those
    // carry an error (the job's code or the record write's own), and whether any, or any failed
    // one, was answered in the cycles from lo to hi
    function void record_responses(input int q, input logic [47:0] ring_end, input longint lo, input longint hi,
                                   output int unsigned answered, output int unsigned errors,
                                   output bit any_in, output bit error_in);
      longint unsigned cpl_addr;
      longint unsigned out_addr;
      int unsigned bag_bytes;
      int unsigned num_bags;
      int unsigned code;
      int unsigned bag;
      int unsigned k;
      bit failed;
      answered = 0;
      errors = 0;
      any_in = 1'b0;
      error_in = 1'b0;
      k = 0;
      for (int i = 0; i < mem.wlog_id.size(); i++) begin
        if (mem.wlog_id[i] != 6'(q) || mem.wlog_addr[i] < q_cpl[q] || mem.wlog_addr[i] >= ring_end) continue;
        if (emp_model_job(q, k, cpl_addr, out_addr, bag_bytes, num_bags, code, bag) == 0)
          $fatal(1, "tb: record write %0d of queue %0d has no job in the model", k, q);
        k++;
        if (mem.wlog_b_cycle[i] == 0) continue;
        failed = code != CODE_OK || mem.wlog_resp[i] != AXI_RESP_OKAY;
        answered++;
        if (failed) errors++;
        if (longint'(mem.wlog_b_cycle[i]) >= lo && longint'(mem.wlog_b_cycle[i]) <= hi) begin
          any_in = 1'b1;
          if (failed) error_in = 1'b1;
        end
      end
    endfunction

    // CPL_COUNT, the log and IRQ_STATUS may show a completion only once its record has its write
    // response. Record responses take 600 to 1,200 cycles and one line of the ring fails its
    // writes, so a count, an entry or a status bit taken at the record's W beat runs ahead of
    // the responses. IRQ_STATUS is cleared without the model and read up to 300 cycles later.
    // A bit set then needs a response from 16 cycles before the clear on, and a response from
    // 16 cycles after the clear to 16 cycles before the read must have set it. The 16 cycles
    // are the slack we allow between a response and its status bit.
    task test_cpl_response();
      localparam int JOBS = 48;
      desc_t desc;
      logic [31:0] count;
      logic [31:0] log_status;
      logic [31:0] irq_status;
      logic [47:0] ring_end;
      longint cleared_at;
      longint read_at;
      int unsigned answered;
      int unsigned errors;
      int unsigned popped;
      int unsigned posted;
      int unsigned polls;
      int unsigned status_hits;
      int unsigned error_hits;
      bit any_early;
      bit error_early;
      bit any_late;
      bit error_late;

      setup_domain(0);
      setup_slot(0, 0, 64, 64, 16, FMT_BF16);
      setup_slot(0, 1, 64, 128, 32, FMT_FP32);
      setup_queue(0, 0, 4);
      apb_write(qreg(0, QREG_IRQ_ENABLE), (32'd1 << QIRQ_CPL_BIT) | (32'd1 << QIRQ_ERR_BIT), USER);
      ring_end = q_cpl[0] + 48'(16 << q_log2[0]);
      mem.write_log = 1'b1;
      mem.add_write_latency_region(q_cpl[0], 49'(16 << q_log2[0]), 600, 1200);
      inject_write_error(q_cpl[0] + 48'(64 * urand(4)), 64, AXI_RESP_SLVERR);

      popped = 0;
      posted = 0;
      polls = 0;
      status_hits = 0;
      error_hits = 0;
      forever begin
        // Count and log against the responses seen by now
        read_reg(qreg(0, QREG_CPL_COUNT), count);
        read_reg(REG_LOG_STATUS, log_status);
        record_responses(0, ring_end, 0, 0, answered, errors, any_early, error_early);
        if (count > answered)
          $fatal(1, "tb: CPL_COUNT %0d with %0d record responses at cycle %0d", count, answered, mem.cycle);
        if (log_status[4:0] + popped > errors)
          $fatal(1, "tb: %0d log entries with %0d failed completions answered at cycle %0d", log_status[4:0] + popped,
                 errors, mem.cycle);

        // Status bits against the responses around a clear
        cleared_at = longint'(mem.cycle);
        apb_write_raw(qreg(0, QREG_IRQ_STATUS), (32'd1 << QIRQ_CPL_BIT) | (32'd1 << QIRQ_ERR_BIT), USER);
        wait_cycles(urand(300));
        read_at = longint'(mem.cycle);
        read_reg(qreg(0, QREG_IRQ_STATUS), irq_status);
        record_responses(0, ring_end, cleared_at - 16, longint'(mem.cycle), answered, errors, any_early, error_early);
        record_responses(0, ring_end, cleared_at + 16, read_at - 16, answered, errors, any_late, error_late);
        if (irq_status[QIRQ_CPL_BIT] && !any_early)
          $fatal(1, "tb: IRQ_STATUS %h at cycle %0d, cleared at %0d, with no record response since", irq_status,
                 read_at, cleared_at);
        if (irq_status[QIRQ_ERR_BIT] && !error_early)
          $fatal(1, "tb: IRQ_STATUS %h at cycle %0d, cleared at %0d, with no failed completion answered since",
                 irq_status, read_at, cleared_at);
        if (!irq_status[QIRQ_CPL_BIT] && any_late)
          $fatal(1, "tb: IRQ_STATUS %h at cycle %0d, cleared at %0d, misses a record response in between",
                 irq_status, read_at, cleared_at);
        if (!irq_status[QIRQ_ERR_BIT] && error_late)
          $fatal(1, "tb: IRQ_STATUS %h at cycle %0d, cleared at %0d, misses a failed completion in between",
                 irq_status, read_at, cleared_at);
        if (irq_status[QIRQ_CPL_BIT]) status_hits++;
        if (irq_status[QIRQ_ERR_BIT]) error_hits++;

        // Entries leave the log in both, since one queue logs in the same order as the model. The
        // model runs jobs at the doorbell, so we keep its log short of full by popping early and
        // posting at most eight jobs ahead.
        if (log_status[4:0] >= 2) begin
          for (int i = 0; i < int'(log_status[4:0]); i++) apb_write(REG_LOG_CTRL, 32'd1 << LOG_CTRL_POP_BIT, USER);
          popped += log_status[4:0];
        end

        // One more job, every fourth one misaligned
        if (posted < JOBS) begin
          if (posted - count < 8) begin
            random_job(0, urand(2), desc, 3, 6);
            if (posted % 4 == 3) desc.out_addr = desc.out_addr + 4;
            post_job(desc);
            posted++;
          end
        end else if (count == JOBS) begin
          break;
        end
        polls++;
        if (polls > 20000) $fatal(1, "tb: CPL_COUNT stays at %0d of %0d", count, JOBS);
      end
      $display("tb: %0d polls, CPL set after a clear in %0d and ERR in %0d, %0d log entries popped", polls,
               status_hits, error_hits, popped);
      if (status_hits == 0 || error_hits == 0) $fatal(1, "tb: IRQ_STATUS never rose between a clear and a read");

      // Both start from a cleared IRQ_STATUS for the final compare
      apb_write(qreg(0, QREG_IRQ_STATUS), 32'h7, USER);
      check_all();
    endtask
