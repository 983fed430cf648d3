// Shared-port workloads with every quota register at its reset value, included in the environment class

    // isolation without the victim's reservation, over 25,000 cycles after 15,000
    task test_isolation_rst();
      test_isolation(1'b0, 15000, 25000);
    endtask

    // wr_slow without the victim's reservation
    task test_wr_slow_rst();
      test_wr_slow(1'b0);
    endtask

    // upd_slow_wr on FP32 dimension 128 rows, eight lines a row
    task test_upd_slow_wr_rows();
      test_upd_slow_wr(128);
    endtask
