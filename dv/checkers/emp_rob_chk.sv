// Handshake and line accounting checks for emp_rob.
module emp_rob_chk (
    clk,
    rst_n,
    sched_row_valid,
    rob_row_ready,
    sched_row_meta,
    sched_row_split,
    rob_burst_valid,
    rdq_burst_ready,
    rob_burst_domain,
    rob_burst_addr,
    rob_burst_beats,
    rdq_rob_valid,
    rob_lookup_valid,
    cache_lookup_ready,
    rob_lookup_domain,
    rob_lookup_jslot,
    rob_lookup_slot,
    rob_lookup_laddr,
    rob_lookup_line,
    rob_lookup_row,
    cache_rd_valid,
    rob_cache_rd_ready,
    cache_rd_domain,
    cache_rd_laddr,
    cache_rd_line,
    cache_rd_row,
    cache_rd_fill,
    cache_rd_mshr,
    rob_fill_valid,
    rob_fill_err,
    rob_fill_data,
    rdq_r_data,
    rdq_r_err,
    cache_wr_valid,
    rob_cache_wr_ready,
    cache_wr_line,
    cache_wr_row,
    cache_wr_err,
    cache_wr_data,
    rob_bag_valid,
    rob_bag_domain,
    wr_d_room,
    running,
    beat_line,
    pending,
    count_valid,
    count_row,
    beat_fresh,
    beat_bypass_s2,
    beat_bypass_written,
    rob_line_valid,
    deq_line_ready,
    rob_line_data,
    rob_line_meta,
    rob_line_first,
    rob_line_last,
    rob_line_sb,
    rob_line_free_valid,
    rob_stop_valid,
    free_count,
    alloc_step,
    alloc_line,
    alloc_at_first,
    free_push,
    free_push_line,
    sel_fire,
    sel_domain,
    sel_line,
    pick_valid,
    pick_meta,
    rob_ent_free_valid,
    rob_ent_free_idx,
    wr_q_uroom,
    rob_urow_valid,
    rob_urow_jslot
);

  `include "emp_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic sched_row_valid;
  input logic rob_row_ready;
  input logic [RM_W-1:0] sched_row_meta;
  input logic [ROW_LINES_W-1:0] sched_row_split;
  input logic rob_burst_valid;
  input logic rdq_burst_ready;
  input logic [DOMAIN_W-1:0] rob_burst_domain;
  input logic [ADDR_W-1:0] rob_burst_addr;
  input logic [BURST_BEATS_W-1:0] rob_burst_beats;
  input logic rdq_rob_valid;
  input logic rob_lookup_valid;
  input logic cache_lookup_ready;
  input logic [DOMAIN_W-1:0] rob_lookup_domain;
  input logic [JSLOT_W-1:0] rob_lookup_jslot;
  input logic [SLOT_W-1:0] rob_lookup_slot;
  input logic [LINE_ADDR_W-1:0] rob_lookup_laddr;
  input logic [LINE_ID_W-1:0] rob_lookup_line;
  input logic [LINE_ID_W-1:0] rob_lookup_row;
  input logic cache_rd_valid;
  input logic rob_cache_rd_ready;
  input logic [DOMAIN_W-1:0] cache_rd_domain;
  input logic [LINE_ADDR_W-1:0] cache_rd_laddr;
  input logic [LINE_ID_W-1:0] cache_rd_line;
  input logic [LINE_ID_W-1:0] cache_rd_row;
  input logic cache_rd_fill;
  input logic [MSHR_W-1:0] cache_rd_mshr;
  input logic rob_fill_valid;
  input logic rob_fill_err;
  input logic [LINE_BITS-1:0] rob_fill_data;
  input logic [LINE_BITS-1:0] rdq_r_data;
  input logic rdq_r_err;
  input logic cache_wr_valid;
  input logic rob_cache_wr_ready;
  input logic [LINE_ID_W-1:0] cache_wr_line;
  input logic [LINE_ID_W-1:0] cache_wr_row;
  input logic cache_wr_err;
  input logic [LINE_BITS-1:0] cache_wr_data;
  input logic rob_bag_valid;
  input logic [DOMAIN_W-1:0] rob_bag_domain;
  input logic [NUM_DOMAINS-1:0] wr_d_room;
  input logic running;
  input logic [LINE_ID_W-1:0] beat_line;
  input logic [ROB_LINES*ROW_LINES_W-1:0] pending;
  input logic count_valid;
  input logic [LINE_ID_W-1:0] count_row;
  input logic beat_fresh;
  input logic beat_bypass_s2;
  input logic beat_bypass_written;
  input logic rob_line_valid;
  input logic deq_line_ready;
  input logic [LINE_BITS-1:0] rob_line_data;
  input logic [RM_W-1:0] rob_line_meta;
  input logic rob_line_first;
  input logic rob_line_last;
  input logic rob_line_sb;
  input logic rob_line_free_valid;
  input logic rob_stop_valid;
  input logic [LINE_CNT_W-1:0] free_count;
  input logic alloc_step;
  input logic [LINE_ID_W-1:0] alloc_line;
  input logic alloc_at_first;
  input logic free_push;
  input logic [LINE_ID_W-1:0] free_push_line;
  input logic sel_fire;
  input logic [DOMAIN_W-1:0] sel_domain;
  input logic [LINE_ID_W-1:0] sel_line;
  input logic pick_valid;
  input logic [RM_W-1:0] pick_meta;
  input logic rob_ent_free_valid;
  input logic [ENT_W-1:0] rob_ent_free_idx;
  input logic [NUM_QUEUES-1:0] wr_q_uroom;
  input logic rob_urow_valid;
  input logic [JSLOT_W-1:0] rob_urow_jslot;

  logic [KIND_W-1:0] in_kind;
  logic [KIND_W-1:0] out_kind;
  logic [ROW_LINES_W-1:0] in_nlines;
  logic in_reads;
  logic out_reads;
  logic [LINE_CNT_W:0] held;

  assign in_kind   = sched_row_meta[RM_KIND_LSB +: KIND_W];
  assign out_kind  = rob_line_meta[RM_KIND_LSB +: KIND_W];
  assign in_nlines = sched_row_meta[RM_NLINES_LSB +: ROW_LINES_W];
  assign in_reads  = in_kind == KIND_ROW || in_kind == KIND_GRAD || in_kind == KIND_UPD;
  assign out_reads = out_kind == KIND_ROW || out_kind == KIND_GRAD || out_kind == KIND_UPD;

  // Granted items are well formed and hold while waiting
  a_item_kind:   assert property (@(posedge clk) disable iff (!rst_n)
                                  sched_row_valid |-> in_kind <= KIND_UPD);
  a_item_upd:    assert property (@(posedge clk) disable iff (!rst_n)
                                  (sched_row_valid && (in_kind == KIND_GRAD || in_kind == KIND_UPD)) |->
                                  (sched_row_meta[RM_UPD_BIT] && !sched_row_meta[RM_CACHE_BIT]));
  a_item_lines:  assert property (@(posedge clk) disable iff (!rst_n)
                                  (sched_row_valid && in_reads) |->
                                  (in_nlines >= 1 && in_nlines <= MAX_ROW_LINES &&
                                   sched_row_split >= 1 && sched_row_split <= in_nlines));
  a_item_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                  (sched_row_valid && !rob_row_ready) |=>
                                  (sched_row_valid && $stable(sched_row_meta) && $stable(sched_row_split)));

  // Bursts
  a_burst_hold:  assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_burst_valid && !rdq_burst_ready) |=>
                                  (rob_burst_valid && $stable({rob_burst_domain, rob_burst_addr, rob_burst_beats})));
  a_burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
                                  rob_burst_valid |-> (rob_burst_addr[LINE_OFS_W-1:0] == '0 &&
                                  rob_burst_beats >= 1 && rob_burst_beats <= MAX_ROW_LINES));
  a_burst_page:  assert property (@(posedge clk) disable iff (!rst_n)
                                  rob_burst_valid |-> (int'(rob_burst_addr[PAGE_OFS_W-1:LINE_OFS_W]) + int'(rob_burst_beats) <= (1 << (PAGE_OFS_W - LINE_OFS_W))));

  // Released lines
  a_line_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_line_valid && !deq_line_ready) |=>
                                  (rob_line_valid && $stable({rob_line_data, rob_line_meta, rob_line_first,
                                                              rob_line_last, rob_line_sb})));
  a_line_sb:     assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_line_valid && rob_line_sb) |-> (!rob_line_first && !rob_line_last &&
                                   (out_kind == KIND_ROW ||
                                    (out_kind == KIND_UPD && rob_line_meta[RM_STATE_BIT]))));
  a_line_marker: assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_line_valid && !out_reads) |-> (rob_line_first && rob_line_last));

  // Every line is either free or held by an item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= held + alloc_step - free_push;
  end

  a_lines_kept:  assert property (@(posedge clk) disable iff (!rst_n) (held + free_count) == ROB_LINES);
  a_free_range:  assert property (@(posedge clk) disable iff (!rst_n) free_count <= ROB_LINES);

  // A line is taken only from the free list and freed only while held
  logic [ROB_LINES-1:0] held_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_line <= '0;
    end else begin
      if (free_push) held_line[free_push_line] <= 1'b0;
      if (alloc_step) held_line[alloc_line] <= 1'b1;
    end
  end

  a_alloc_free_line: assert property (@(posedge clk) disable iff (!rst_n)
                                      alloc_step |-> !held_line[alloc_line]);
  a_free_held_line:  assert property (@(posedge clk) disable iff (!rst_n)
                                      free_push |-> held_line[free_push_line]);
  a_beat_held_line:  assert property (@(posedge clk) disable iff (!rst_n)
                                      count_valid |-> held_line[beat_line]);

  // Beats that take their line from the pipeline rather than the RAM
  c_beat_bypass_s2:      cover property (@(posedge clk) disable iff (!rst_n)
                                         count_valid && !beat_fresh && beat_bypass_s2);
  c_beat_bypass_written: cover property (@(posedge clk) disable iff (!rst_n)
                                         count_valid && !beat_fresh && !beat_bypass_s2 && beat_bypass_written);

  // Items of a domain are released in grant order. The counters are one bit
  // wider than a line number, so a release out of order shows even with
  // every line held.
  localparam SEQ_W = LINE_ID_W + 1;

  logic [SEQ_W-1:0] grant_seq [NUM_DOMAINS];
  logic [SEQ_W-1:0] leave_seq [NUM_DOMAINS];
  logic [SEQ_W-1:0] alloc_seq;
  logic [SEQ_W-1:0] line_seq  [ROB_LINES];
  logic [DOMAIN_W-1:0] in_domain;
  logic [SEQ_W-1:0] sel_seq;
  logic [SEQ_W-1:0] sel_expect;

  assign in_domain  = sched_row_meta[RM_DOMAIN_LSB +: DOMAIN_W];
  assign sel_seq    = line_seq[sel_line];
  assign sel_expect = leave_seq[sel_domain];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_seq <= '{default: '0};
      leave_seq <= '{default: '0};
    end else begin
      if (sched_row_valid && rob_row_ready) grant_seq[in_domain] <= grant_seq[in_domain] + 1'b1;
      if (sel_fire) leave_seq[sel_domain] <= leave_seq[sel_domain] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_row_valid && rob_row_ready) alloc_seq <= grant_seq[in_domain];
    if (alloc_step && alloc_at_first) line_seq[alloc_line] <= alloc_seq;
  end

  a_release_order: assert property (@(posedge clk) disable iff (!rst_n) sel_fire |-> sel_seq == sel_expect);

  // Cache handshakes
  a_lookup_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                    (rob_lookup_valid && !cache_lookup_ready) |=>
                                    (rob_lookup_valid && $stable({rob_lookup_domain, rob_lookup_jslot, rob_lookup_slot,
                                                                  rob_lookup_laddr, rob_lookup_line, rob_lookup_row})));
  a_cache_rd_hold: assert property (@(posedge clk) disable iff (!rst_n)
                                    (cache_rd_valid && !rob_cache_rd_ready) |=>
                                    (cache_rd_valid && $stable({cache_rd_domain, cache_rd_laddr, cache_rd_line,
                                                                cache_rd_row, cache_rd_fill, cache_rd_mshr})));
  a_cache_wr_hold: assert property (@(posedge clk) disable iff (!rst_n)
                                    (cache_wr_valid && !rob_cache_wr_ready) |=>
                                    (cache_wr_valid && $stable({cache_wr_line, cache_wr_row, cache_wr_err,
                                                                cache_wr_data})));
  a_fill_copy:     assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_fill_valid |-> $past(rdq_rob_valid));
  a_fill_data:     assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_fill_valid |-> (rob_fill_data == $past(rdq_r_data) &&
                                                        rob_fill_err == $past(rdq_r_err)));

  // A cache write waits only for an R beat into its bank. The beat is
  // written in the cycle after it arrives, when its line is known.
  a_cache_wr_bank: assert property (@(posedge clk) disable iff (!rst_n)
                                    (cache_wr_valid && running && !rob_cache_wr_ready) |->
                                    (count_valid && beat_line[0] == cache_wr_line[0]));
  a_cache_wr_r:    assert property (@(posedge clk) disable iff (!rst_n)
                                    (cache_wr_valid && rob_cache_wr_ready && count_valid) |->
                                    (beat_line[0] != cache_wr_line[0]));

  // Every lookup line is written exactly once before it leaves
  localparam logic [1:0] LK_IDLE    = 2'd0;
  localparam logic [1:0] LK_WAIT    = 2'd1;
  localparam logic [1:0] LK_WRITTEN = 2'd2;

  logic [1:0] lookup_state [ROB_LINES];
  wire        lookup_take = rob_lookup_valid && cache_lookup_ready;
  wire        cache_write = cache_wr_valid && rob_cache_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_state <= '{default: LK_IDLE};
    end else begin
      if (free_push) lookup_state[free_push_line] <= LK_IDLE;
      if (count_valid && lookup_state[beat_line] == LK_WAIT) lookup_state[beat_line] <= LK_WRITTEN;
      if (cache_write) lookup_state[cache_wr_line] <= LK_WRITTEN;
      if (lookup_take) lookup_state[rob_lookup_line] <= LK_WAIT;
    end
  end

  a_lookup_line:   assert property (@(posedge clk) disable iff (!rst_n)
                                    lookup_take |-> lookup_state[rob_lookup_line] == LK_IDLE);
  a_cache_wr_line: assert property (@(posedge clk) disable iff (!rst_n)
                                    cache_write |-> lookup_state[cache_wr_line] == LK_WAIT);
  a_r_once:        assert property (@(posedge clk) disable iff (!rst_n)
                                    count_valid |-> lookup_state[beat_line] != LK_WRITTEN);
  a_free_written:  assert property (@(posedge clk) disable iff (!rst_n)
                                    free_push |-> lookup_state[free_push_line] != LK_WAIT);
  a_cache_rd_line: assert property (@(posedge clk) disable iff (!rst_n)
                                    (cache_rd_valid && rob_cache_rd_ready) |-> lookup_state[cache_rd_line] == LK_WAIT);

  // Arrival counts never drop below zero
  // The R count drops one cycle after its beat and a cache write in the
  // cycle it is taken, so a row can lose two in one cycle.
  logic [ROW_LINES_W-1:0] left_r;
  logic [ROW_LINES_W-1:0] left_c;
  logic                   same_row;

  assign left_r   = pending[count_row*ROW_LINES_W +: ROW_LINES_W];
  assign left_c   = pending[cache_wr_row*ROW_LINES_W +: ROW_LINES_W];
  assign same_row = count_valid && cache_write && (count_row == cache_wr_row);

  a_count_r:       assert property (@(posedge clk) disable iff (!rst_n)
                                    count_valid |-> int'(left_r) >= 1 + int'(same_row));
  a_count_c:       assert property (@(posedge clk) disable iff (!rst_n)
                                    cache_write |-> int'(left_c) >= 1 + int'(same_row));
  c_two_arrivals:  cover property (@(posedge clk) disable iff (!rst_n) same_row);

  // Bag starts
  // Every rob_bag pulse is matched, in order per domain, by the first line
  // of a bag leaving on rob_line. A row that failed leaves as a FAULT with
  // its own position and still starts its bag.
  logic                       line_take;
  logic                       line_bag;
  logic [DOMAIN_W-1:0]        out_domain;
  logic                       out_first_pos;
  logic [3:0]                 bags_open [NUM_DOMAINS];

  assign line_take     = rob_line_valid && deq_line_ready;
  assign out_domain    = rob_line_meta[RM_DOMAIN_LSB +: DOMAIN_W];
  assign out_first_pos = rob_line_meta[RM_FIRST_BIT] && rob_line_meta[RM_PART_LSB +: 2] == 2'd0;
  assign line_bag      = line_take && !rob_line_sb && rob_line_first && !rob_line_meta[RM_UPD_BIT] &&
                         (out_kind == KIND_EMPTY ||
                          ((out_kind == KIND_ROW || out_kind == KIND_ZERO) && out_first_pos) ||
                          (out_kind == KIND_FAULT && out_first_pos &&
                           rob_line_meta[RM_CODE_LSB +: CODE_W] == CODE_ROW_READ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bags_open <= '{default: '0};
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        bags_open[d] <= bags_open[d] + 4'(rob_bag_valid && rob_bag_domain == d)
                                     - 4'(line_bag && out_domain == d);
      end
    end
  end

  a_bag_line:      assert property (@(posedge clk) disable iff (!rst_n)
                                    line_bag |-> bags_open[out_domain] != 0);
  a_bag_ahead:     assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_bag_valid |-> bags_open[rob_bag_domain] < 4'd8);

  // What each row waits on when picked, kept per first line from its grant
  logic [RM_W-1:0]       grant_meta;
  logic                  line_upd   [ROB_LINES];
  logic                  line_urow  [ROB_LINES];
  logic [QUEUE_W-1:0]    line_queue [ROB_LINES];
  logic                  sel_upd;
  logic                  sel_urow;
  logic [QUEUE_W-1:0]    sel_queue;

  always_ff @(posedge clk) begin
    if (sched_row_valid && rob_row_ready) grant_meta <= sched_row_meta;
    if (alloc_step && alloc_at_first) begin
      line_upd[alloc_line]   <= grant_meta[RM_UPD_BIT];
      line_urow[alloc_line]  <= grant_meta[RM_KIND_LSB +: KIND_W] == KIND_UPD;
      line_queue[alloc_line] <= grant_meta[RM_JSLOT_LSB + JSEQ_W +: QUEUE_W];
    end
  end

  assign sel_upd   = line_upd[sel_line];
  assign sel_urow  = line_urow[sel_line];
  assign sel_queue = line_queue[sel_line];

  // No gather item of a domain without output room starts, and no UPD of a
  // queue without row room
  a_room_gate:     assert property (@(posedge clk) disable iff (!rst_n)
                                    (sel_fire && !sel_upd) |-> wr_d_room[sel_domain]);
  a_urow_gate:     assert property (@(posedge clk) disable iff (!rst_n)
                                    (sel_fire && sel_urow) |-> wr_q_uroom[sel_queue]);

  // A domain sits out the cycle after its pick, so its bag starts are at
  // least two cycles apart. emp_wr counts on that for the lag of wr_d_room.
  a_pick_gap:      assert property (@(posedge clk) disable iff (!rst_n)
                                    sel_fire |=> !(sel_fire && sel_domain == $past(sel_domain)));
  a_bag_gap:       assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_bag_valid |=> !(rob_bag_valid && rob_bag_domain == $past(rob_bag_domain)));

  // Update jobs
  // A UPD leaves either downstream, announced on rob_urow in the cycle after
  // its pick, or with its update table entry freed one cycle later, never
  // both. An entry is live here from the grant of its UPD until one of the
  // two, and is granted again only after that.
  logic [KIND_W-1:0]   pick_kind;
  logic [ENT_W-1:0]    pick_ent;
  logic                pick_upd_row;
  logic [NUM_ENTS-1:0] ent_live;
  logic                line_upd_row;
  logic [LINE_CNT_W:0] urow_open [NUM_JSLOTS];
  logic [JSLOT_W-1:0]  out_jslot;

  assign pick_kind    = pick_meta[RM_KIND_LSB +: KIND_W];
  assign pick_ent     = pick_meta[RM_ENT_LSB +: ENT_W];
  assign pick_upd_row = pick_valid && pick_kind == KIND_UPD;
  assign out_jslot    = rob_line_meta[RM_JSLOT_LSB +: JSLOT_W];
  assign line_upd_row = line_take && !rob_line_sb && rob_line_first && out_kind == KIND_UPD;

  // Row room as it was at the pick
  logic                  pick_fired;
  logic [NUM_QUEUES-1:0] pick_uroom;
  logic [QUEUE_W-1:0]    urow_queue;

  assign urow_queue = rob_urow_jslot[JSEQ_W +: QUEUE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_fired <= 1'b0;
      pick_uroom <= '0;
    end else begin
      pick_fired <= sel_fire;
      pick_uroom <= wr_q_uroom;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_live  <= '0;
      urow_open <= '{default: '0};
    end else begin
      if (rob_urow_valid) ent_live[pick_ent] <= 1'b0;
      if (rob_ent_free_valid) ent_live[rob_ent_free_idx] <= 1'b0;
      if (sched_row_valid && rob_row_ready && in_kind == KIND_UPD)
        ent_live[sched_row_meta[RM_ENT_LSB +: ENT_W]] <= 1'b1;
      for (int j = 0; j < NUM_JSLOTS; j++) begin
        urow_open[j] <= urow_open[j] + (LINE_CNT_W + 1)'(rob_urow_valid && rob_urow_jslot == j)
                                     - (LINE_CNT_W + 1)'(line_upd_row && out_jslot == j);
      end
    end
  end

  a_ent_grant:     assert property (@(posedge clk) disable iff (!rst_n)
                                    (sched_row_valid && rob_row_ready && in_kind == KIND_UPD) |->
                                    !ent_live[sched_row_meta[RM_ENT_LSB +: ENT_W]]);
  a_ent_free_once: assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_ent_free_valid |-> ent_live[rob_ent_free_idx]);
  a_ent_free_upd:  assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_ent_free_valid |-> ($past(pick_upd_row) && !$past(rob_urow_valid) &&
                                                            rob_ent_free_idx == $past(pick_ent)));
  a_upd_leaves:    assert property (@(posedge clk) disable iff (!rst_n)
                                    (pick_upd_row && !rob_urow_valid) |=> rob_ent_free_valid);
  a_urow_pick:     assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_urow_valid |-> (pick_upd_row && ent_live[pick_ent] &&
                                                        rob_urow_jslot == pick_meta[RM_JSLOT_LSB +: JSLOT_W]));
  a_urow_room:     assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_urow_valid |-> (pick_fired && pick_uroom[urow_queue]));
  a_urow_line:     assert property (@(posedge clk) disable iff (!rst_n)
                                    line_upd_row |-> urow_open[out_jslot] != 0);
  a_urow_bound:    assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_urow_valid |-> urow_open[rob_urow_jslot] < ROB_LINES);
  a_bag_gather:    assert property (@(posedge clk) disable iff (!rst_n)
                                    rob_bag_valid |-> (pick_valid && !pick_meta[RM_UPD_BIT]));

  a_no_x:        assert property (@(posedge clk) disable iff (!rst_n)
                                  !$isunknown({rob_row_ready, rob_burst_valid, rob_line_valid,
                                               rob_line_free_valid, rob_stop_valid, rob_lookup_valid,
                                               rob_cache_rd_ready, rob_cache_wr_ready, rob_fill_valid,
                                               rob_bag_valid, rob_urow_valid, rob_ent_free_valid}));

endmodule

bind emp_rob emp_rob_chk u_rob_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sched_row_valid     (sched_row_valid),
    .rob_row_ready       (rob_row_ready),
    .sched_row_meta      (sched_row_meta),
    .sched_row_split     (sched_row_split),
    .rob_burst_valid     (rob_burst_valid),
    .rdq_burst_ready     (rdq_burst_ready),
    .rob_burst_domain    (rob_burst_domain),
    .rob_burst_addr      (rob_burst_addr),
    .rob_burst_beats     (rob_burst_beats),
    .rdq_rob_valid       (rdq_rob_valid),
    .rob_lookup_valid    (rob_lookup_valid),
    .cache_lookup_ready  (cache_lookup_ready),
    .rob_lookup_domain   (rob_lookup_domain),
    .rob_lookup_jslot    (rob_lookup_jslot),
    .rob_lookup_slot     (rob_lookup_slot),
    .rob_lookup_laddr    (rob_lookup_laddr),
    .rob_lookup_line     (rob_lookup_line),
    .rob_lookup_row      (rob_lookup_row),
    .cache_rd_valid      (cache_rd_valid),
    .rob_cache_rd_ready  (rob_cache_rd_ready),
    .cache_rd_domain     (cache_rd_domain),
    .cache_rd_laddr      (cache_rd_laddr),
    .cache_rd_line       (cache_rd_line),
    .cache_rd_row        (cache_rd_row),
    .cache_rd_fill       (cache_rd_fill),
    .cache_rd_mshr       (cache_rd_mshr),
    .rob_fill_valid      (rob_fill_valid),
    .rob_fill_err        (rob_fill_err),
    .rob_fill_data       (rob_fill_data),
    .rdq_r_data          (rdq_r_data),
    .rdq_r_err           (rdq_r_err),
    .cache_wr_valid      (cache_wr_valid),
    .rob_cache_wr_ready  (rob_cache_wr_ready),
    .cache_wr_line       (cache_wr_line),
    .cache_wr_row        (cache_wr_row),
    .cache_wr_err        (cache_wr_err),
    .cache_wr_data       (cache_wr_data),
    .rob_bag_valid       (rob_bag_valid),
    .rob_bag_domain      (rob_bag_domain),
    .wr_d_room           (wr_d_room),
    .running             (running),
    .beat_line           (u_lines.beat_line),
    .pending             (u_lines.pending),
    .count_valid         (u_lines.count_valid),
    .count_row           (u_lines.count_row),
    .beat_fresh          (u_lines.beat_fresh_s1),
    .beat_bypass_s2      (u_lines.bypass_s2),
    .beat_bypass_written (u_lines.bypass_written),
    .rob_line_valid      (rob_line_valid),
    .deq_line_ready      (deq_line_ready),
    .rob_line_data       (rob_line_data),
    .rob_line_meta       (rob_line_meta),
    .rob_line_first      (rob_line_first),
    .rob_line_last       (rob_line_last),
    .rob_line_sb         (rob_line_sb),
    .rob_line_free_valid (rob_line_free_valid),
    .rob_stop_valid      (rob_stop_valid),
    .free_count          (ROB_LINES[LINE_CNT_W-1:0] - init_line + free_ram_count + LINE_CNT_W'(free_head_valid)),
    .alloc_step          (alloc_step),
    .alloc_line          (alloc_line),
    .alloc_at_first      (alloc_at_first),
    .free_push           (free_push),
    .free_push_line      (free_push_line),
    .sel_fire            (sel_fire),
    .sel_domain          (sel_domain),
    .sel_line            (sel_line),
    .pick_valid          (u_release.pick_valid_s1),
    .pick_meta           (u_release.pick_meta),
    .rob_ent_free_valid  (rob_ent_free_valid),
    .rob_ent_free_idx    (rob_ent_free_idx),
    .wr_q_uroom          (wr_q_uroom),
    .rob_urow_valid      (rob_urow_valid),
    .rob_urow_jslot      (rob_urow_jslot)
);
