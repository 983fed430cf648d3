// Handshake, ownership and answer checks for emp_cache.
module emp_cache_chk (
    clk,
    rst_n,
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
    rob_fill_mshr,
    cache_wr_valid,
    rob_cache_wr_ready,
    cache_wr_line,
    cache_wr_row,
    cache_wr_err,
    cache_wr_data,
    cache_tag_free_valid,
    cache_tag_free_domain,
    hit_fire,
    s1_rd_valid,
    s1_line,
    s1_domain,
    merge_valid,
    eng_wr_valid,
    eng_rd_valid,
    eng_wr_line,
    out_domain
);

  `include "emp_defs.vh"

  input logic clk;
  input logic rst_n;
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
  input logic [MSHR_W-1:0] rob_fill_mshr;
  input logic cache_wr_valid;
  input logic rob_cache_wr_ready;
  input logic [LINE_ID_W-1:0] cache_wr_line;
  input logic [LINE_ID_W-1:0] cache_wr_row;
  input logic cache_wr_err;
  input logic [LINE_BITS-1:0] cache_wr_data;
  input logic cache_tag_free_valid;
  input logic [DOMAIN_W-1:0] cache_tag_free_domain;
  input logic hit_fire;
  input logic s1_rd_valid;
  input logic [LINE_ID_W-1:0] s1_line;
  input logic [DOMAIN_W-1:0] s1_domain;
  input logic merge_valid;
  input logic eng_wr_valid;
  input logic eng_rd_valid;
  input logic [LINE_ID_W-1:0] eng_wr_line;
  input logic [DOMAIN_W-1:0] out_domain;

  // Handshakes hold while waiting
  a_lookup_hold: assert property (@(posedge clk) disable iff (!rst_n)
                                  (rob_lookup_valid && !cache_lookup_ready) |=>
                                  (rob_lookup_valid && $stable({rob_lookup_domain, rob_lookup_jslot, rob_lookup_slot,
                                                                rob_lookup_laddr, rob_lookup_line, rob_lookup_row})));
  a_rd_hold:     assert property (@(posedge clk) disable iff (!rst_n)
                                  (cache_rd_valid && !rob_cache_rd_ready) |=>
                                  (cache_rd_valid && $stable({cache_rd_domain, cache_rd_laddr, cache_rd_line,
                                                              cache_rd_row, cache_rd_fill, cache_rd_mshr})));
  a_wr_hold:     assert property (@(posedge clk) disable iff (!rst_n)
                                  (cache_wr_valid && !rob_cache_wr_ready) |=>
                                  (cache_wr_valid && $stable({cache_wr_line, cache_wr_row, cache_wr_err, cache_wr_data})));

  // Nothing is offered or accepted in reset or in the cycle it ends. The
  // state before the first reset is random, so the check starts with it.
  logic reset_seen;
  initial begin
    reset_seen = 1'b0;
    forever @(posedge clk) if (!rst_n) reset_seen = 1'b1;
  end

  a_reset_quiet: assert property (@(posedge clk)
                                  (reset_seen && (!rst_n || $rose(rst_n))) |->
                                  !cache_lookup_ready && !cache_rd_valid && !cache_wr_valid && !cache_tag_free_valid);

  // One tag per write taken, in the next cycle and for the write's domain
  a_tag_free:    assert property (@(posedge clk) disable iff (!rst_n)
                                  cache_tag_free_valid == $past(cache_wr_valid && rob_cache_wr_ready));
  a_tag_domain:  assert property (@(posedge clk) disable iff (!rst_n)
                                  cache_tag_free_valid |-> cache_tag_free_domain == $past(out_domain));

  // Every accepted lookup is answered exactly once: by a hit, a fill or
  // uncached read issued at stage 1, or by the fill engine for a merged waiter.
  logic [ROB_LINES-1:0] open_line;
  logic [ROB_LINES-1:0] owed_write;
  logic [ROB_LINES-1:0] merged_line;
  logic                 lookup_take;
  logic                 wr_take;
  logic                 s1_answer;
  logic                 eng_answer;

  assign lookup_take = rob_lookup_valid && cache_lookup_ready;
  assign wr_take     = cache_wr_valid && rob_cache_wr_ready;
  assign s1_answer   = hit_fire || s1_rd_valid;
  assign eng_answer  = eng_wr_valid || eng_rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_line   <= '0;
      owed_write  <= '0;
      merged_line <= '0;
    end else begin
      if (s1_answer || merge_valid) open_line[s1_line] <= 1'b0;
      if (lookup_take) open_line[rob_lookup_line] <= 1'b1;
      if (merge_valid) merged_line[s1_line] <= 1'b1;
      if (eng_answer) merged_line[eng_wr_line] <= 1'b0;
      if (wr_take) owed_write[cache_wr_line] <= 1'b0;
      if (hit_fire) owed_write[s1_line] <= 1'b1;
      if (eng_wr_valid) owed_write[eng_wr_line] <= 1'b1;
    end
  end

  a_lookup_fresh:  assert property (@(posedge clk) disable iff (!rst_n)
                                    lookup_take |-> !open_line[rob_lookup_line] && !merged_line[rob_lookup_line] &&
                                                    !owed_write[rob_lookup_line]);
  a_s1_answer:     assert property (@(posedge clk) disable iff (!rst_n)
                                    (s1_answer || merge_valid) |-> open_line[s1_line]);
  a_s1_one:        assert property (@(posedge clk) disable iff (!rst_n)
                                    !(hit_fire && s1_rd_valid) && !(merge_valid && (hit_fire || s1_rd_valid)));
  a_eng_answer:    assert property (@(posedge clk) disable iff (!rst_n)
                                    eng_answer |-> merged_line[eng_wr_line] && !(eng_wr_valid && eng_rd_valid));
  a_write_owed:    assert property (@(posedge clk) disable iff (!rst_n)
                                    wr_take |-> owed_write[cache_wr_line] && cache_wr_row <= ROB_LINES - 1);
  a_rd_line:       assert property (@(posedge clk) disable iff (!rst_n)
                                    (cache_rd_valid && rob_cache_rd_ready) |->
                                    !open_line[cache_rd_line] && !merged_line[cache_rd_line]);

  // A fill beat comes once for an MSHR whose fill read went out
  logic [NUM_MSHRS-1:0] fill_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_out <= '0;
    end else begin
      if (rob_fill_valid) fill_out[rob_fill_mshr] <= 1'b0;
      if (cache_rd_valid && rob_cache_rd_ready && cache_rd_fill) fill_out[cache_rd_mshr] <= 1'b1;
    end
  end

  a_fill_once:   assert property (@(posedge clk) disable iff (!rst_n)
                                  rob_fill_valid |-> fill_out[rob_fill_mshr]);

  a_no_x:        assert property (@(posedge clk) disable iff (!rst_n)
                                  !$isunknown({cache_lookup_ready, cache_rd_valid, cache_wr_valid,
                                               cache_tag_free_valid}));

endmodule

// Line store and MSHR invariants
module emp_cache_state_chk (
    clk,
    rst_n,
    inst_we,
    inst_set,
    inst_tag,
    walk1_valid,
    walk1_set,
    walk_clear,
    valid_q,
    s1_decide,
    hit_1h,
    s1_valid,
    hold_valid,
    lookup_ready,
    hit_fire,
    s1_conflict,
    busy,
    filled,
    marked,
    failed,
    count,
    alloc_valid,
    alloc_id,
    merge_valid,
    merge_id,
    inst_done,
    free_now,
    e1_mshr,
    cur_valid,
    cur_mshr,
    cur_next
);

  `include "emp_defs.vh"

  localparam WCOUNT_W = WAITER_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [CACHE_WAYS-1:0] inst_we;
  input logic [SET_W-1:0] inst_set;
  input logic [CACHE_TAG_W-1:0] inst_tag;
  input logic walk1_valid;
  input logic [SET_W-1:0] walk1_set;
  input logic [CACHE_WAYS-1:0] walk_clear;
  input logic [CACHE_SETS*CACHE_WAYS-1:0] valid_q;
  input logic s1_decide;
  input logic [CACHE_WAYS-1:0] hit_1h;
  input logic s1_valid;
  input logic hold_valid;
  input logic lookup_ready;
  input logic hit_fire;
  input logic s1_conflict;
  input logic [NUM_MSHRS-1:0] busy;
  input logic [NUM_MSHRS-1:0] filled;
  input logic [NUM_MSHRS-1:0] marked;
  input logic [NUM_MSHRS-1:0] failed;
  input logic [NUM_MSHRS*WCOUNT_W-1:0] count;
  input logic alloc_valid;
  input logic [MSHR_W-1:0] alloc_id;
  input logic merge_valid;
  input logic [MSHR_W-1:0] merge_id;
  input logic inst_done;
  input logic free_now;
  input logic [MSHR_W-1:0] e1_mshr;
  input logic cur_valid;
  input logic [MSHR_W-1:0] cur_mshr;
  input logic [WCOUNT_W-1:0] cur_next;

  // Shadow of the tag RAMs
  logic [CACHE_TAG_W-1:0] shadow [CACHE_SETS][CACHE_WAYS];

  always_ff @(posedge clk) begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (inst_we[w]) shadow[inst_set][w] <= inst_tag;
    end
  end

  // An install never puts a line into a set that still holds it in another way
  logic install_dup;

  always_comb begin
    install_dup = 1'b0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if ((|inst_we) && !inst_we[w] && valid_q[inst_set*CACHE_WAYS + w] && shadow[inst_set][w] == inst_tag &&
          !(walk1_valid && walk1_set == inst_set && walk_clear[w])) begin
        install_dup = 1'b1;
      end
    end
  end

  a_one_way:        assert property (@(posedge clk) disable iff (!rst_n) !install_dup);
  a_one_hit:        assert property (@(posedge clk) disable iff (!rst_n) s1_decide |-> $onehot0(hit_1h));
  a_install_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inst_we));

  // One-port data RAMs, an install wins and the hit waits a cycle
  a_data_port:      assert property (@(posedge clk) disable iff (!rst_n)
                                     !(|(inst_we & (hit_fire ? hit_1h : {CACHE_WAYS{1'b0}}))));
  c_hit_behind_install: cover property (@(posedge clk) disable iff (!rst_n) s1_decide && s1_conflict);

  // Hold buffer in front of stage 1
  a_hold_behind:    assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> s1_valid);
  a_hold_ready:     assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !lookup_ready);

  // MSHRs
  logic [NUM_MSHRS-1:0] count_ok;

  always_comb begin
    for (int i = 0; i < NUM_MSHRS; i++) begin
      count_ok[i] = !busy[i] || (count[i*WCOUNT_W +: WCOUNT_W] >= 1 &&
                                 count[i*WCOUNT_W +: WCOUNT_W] <= MSHR_WAITERS);
    end
  end

  a_waiters:       assert property (@(posedge clk) disable iff (!rst_n) &count_ok);
  a_alloc_free:    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !busy[alloc_id]);
  a_merge_open:    assert property (@(posedge clk) disable iff (!rst_n)
                                    merge_valid |-> busy[merge_id] && !filled[merge_id] && !marked[merge_id] &&
                                                    !failed[merge_id] &&
                                                    count[merge_id*WCOUNT_W +: WCOUNT_W] < MSHR_WAITERS);
  a_install_clean: assert property (@(posedge clk) disable iff (!rst_n)
                                    inst_done |-> busy[e1_mshr] && !marked[e1_mshr] && !failed[e1_mshr]);
  a_free_done:     assert property (@(posedge clk) disable iff (!rst_n)
                                    free_now |-> busy[e1_mshr] && filled[e1_mshr] &&
                                                  !(cur_valid && cur_mshr == e1_mshr));
  a_walk_count:    assert property (@(posedge clk) disable iff (!rst_n)
                                    cur_valid |-> cur_next < count[cur_mshr*WCOUNT_W +: WCOUNT_W]);

endmodule

bind emp_cache emp_cache_chk u_cache_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rob_lookup_valid      (rob_lookup_valid),
    .cache_lookup_ready    (cache_lookup_ready),
    .rob_lookup_domain     (rob_lookup_domain),
    .rob_lookup_jslot      (rob_lookup_jslot),
    .rob_lookup_slot       (rob_lookup_slot),
    .rob_lookup_laddr      (rob_lookup_laddr),
    .rob_lookup_line       (rob_lookup_line),
    .rob_lookup_row        (rob_lookup_row),
    .cache_rd_valid        (cache_rd_valid),
    .rob_cache_rd_ready    (rob_cache_rd_ready),
    .cache_rd_domain       (cache_rd_domain),
    .cache_rd_laddr        (cache_rd_laddr),
    .cache_rd_line         (cache_rd_line),
    .cache_rd_row          (cache_rd_row),
    .cache_rd_fill         (cache_rd_fill),
    .cache_rd_mshr         (cache_rd_mshr),
    .rob_fill_valid        (rob_fill_valid),
    .rob_fill_mshr         (rob_fill_mshr),
    .cache_wr_valid        (cache_wr_valid),
    .rob_cache_wr_ready    (rob_cache_wr_ready),
    .cache_wr_line         (cache_wr_line),
    .cache_wr_row          (cache_wr_row),
    .cache_wr_err          (cache_wr_err),
    .cache_wr_data         (cache_wr_data),
    .cache_tag_free_valid  (cache_tag_free_valid),
    .cache_tag_free_domain (cache_tag_free_domain),
    .hit_fire              (u_lookup.hit_fire),
    .s1_rd_valid           (s1_rd_valid),
    .s1_line               (s1_line),
    .s1_domain             (s1_domain),
    .merge_valid           (merge_valid),
    .eng_wr_valid          (eng_wr_valid),
    .eng_rd_valid          (eng_rd_valid),
    .eng_wr_line           (eng_wr_line),
    .out_domain            (u_outq.out_domain)
);

bind emp_cache emp_cache_state_chk u_cache_state_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .inst_we     (u_lookup.inst_we),
    .inst_set    (u_lookup.inst_set),
    .inst_tag    (u_lookup.inst_tag),
    .walk1_valid (u_lookup.walk1_valid),
    .walk1_set   (u_lookup.walk1_set),
    .walk_clear  (u_lookup.walk_clear),
    .valid_q     (u_lookup.valid_q),
    .s1_decide   (u_lookup.s1_valid && u_lookup.s1_tags_ok),
    .hit_1h      (u_lookup.hit_1h),
    .s1_valid    (u_lookup.s1_valid),
    .hold_valid  (u_lookup.hold_valid),
    .lookup_ready (cache_lookup_ready),
    .hit_fire    (u_lookup.hit_fire),
    .s1_conflict (u_lookup.s1_conflict),
    .busy        (u_mshr.busy),
    .filled      (u_mshr.filled),
    .marked      (u_mshr.marked),
    .failed      (u_mshr.failed),
    .count       (u_mshr.count),
    .alloc_valid (alloc_valid),
    .alloc_id    (alloc_id),
    .merge_valid (merge_valid),
    .merge_id    (merge_id),
    .inst_done   (inst_done),
    .free_now    (u_mshr.free_now),
    .e1_mshr     (u_mshr.e1_mshr),
    .cur_valid   (u_mshr.cur_valid),
    .cur_mshr    (u_mshr.cur_mshr),
    .cur_next    (u_mshr.cur_next)
);

// Answers, installs and tag returns as the formal proof states them
module emp_cache_answer_chk (
    clk,
    rst_n,
    regs_d_way_mask,
    lookup_take,
    rob_lookup_domain,
    rob_lookup_laddr,
    rob_lookup_line,
    rob_lookup_row,
    rd_take,
    cache_rd_domain,
    cache_rd_laddr,
    cache_rd_line,
    cache_rd_row,
    cache_rd_fill,
    cache_rd_mshr,
    rob_fill_valid,
    rob_fill_mshr,
    rob_fill_err,
    wr_take,
    cache_wr_line,
    cache_wr_row,
    cache_tag_free_valid,
    cache_tag_free_domain,
    alloc_valid,
    alloc_id,
    s1_laddr,
    s1_domain,
    inst_done,
    inst_laddr,
    inst_we,
    inst_mshr,
    free_now,
    free_mshr,
    sweep_state,
    walk_lo,
    walk_hi,
    s1_valid,
    hold_valid,
    read_count,
    outq_reserved,
    cache_wr_valid,
    mshr_busy,
    mshr_filled,
    mshr_failed,
    mshr_marked,
    mshr_laddr,
    mshr_owner,
    e1_valid,
    e1_head,
    e1_last,
    e1_failed,
    e1_laddr,
    e1_mask,
    cur_valid,
    cur_mshr,
    free_any,
    free_id,
    fill_queue_mem,
    fill_queue_rd_ptr,
    fill_queue_wr_ptr,
    fill_queue_used,
    read_queue_mem,
    read_queue_rd_ptr,
    read_queue_wr_ptr,
    lru,
    mark_step,
    mark_tail,
    mark_check,
    mark_valid,
    mark_id,
    mark_index_q,
    mark_line_q,
    hold_domain,
    hold_laddr,
    hold_line,
    hold_row,
    s1_line,
    s1_row,
    s2_write,
    s2_domain,
    s2_line,
    s2_row,
    outq_ready,
    outq_rd_ptr,
    outq_wr_ptr,
    outq_meta,
    out_domain,
    waiter_mem,
    waiter_rdata,
    mshr_count,
    cur_next,
    cur_count
);

  `include "emp_defs.vh"

  localparam [2:0] ST_BOUNDS = 3'd3;
  localparam [2:0] ST_WALK = 3'd4;
  localparam RQ_DEPTH = 4;
  localparam RQ_W = DOMAIN_W + LINE_ADDR_W + 2 * LINE_ID_W + 1 + MSHR_W;
  localparam OQ_DEPTH = 4;
  localparam OQ_META_W = 2 * LINE_ID_W + 1;
  localparam OQ_ENTRY_W = DOMAIN_W + 2;
  localparam WCOUNT_W = WAITER_W + 1;
  localparam WAITER_REC = DOMAIN_W + JSLOT_W + 2 * LINE_ID_W;

  input logic clk;
  input logic rst_n;
  input logic [NUM_DOMAINS*CACHE_WAYS-1:0] regs_d_way_mask;
  input logic lookup_take;
  input logic [DOMAIN_W-1:0] rob_lookup_domain;
  input logic [LINE_ADDR_W-1:0] rob_lookup_laddr;
  input logic [LINE_ID_W-1:0] rob_lookup_line;
  input logic [LINE_ID_W-1:0] rob_lookup_row;
  input logic rd_take;
  input logic [DOMAIN_W-1:0] cache_rd_domain;
  input logic [LINE_ADDR_W-1:0] cache_rd_laddr;
  input logic [LINE_ID_W-1:0] cache_rd_line;
  input logic [LINE_ID_W-1:0] cache_rd_row;
  input logic cache_rd_fill;
  input logic [MSHR_W-1:0] cache_rd_mshr;
  input logic rob_fill_valid;
  input logic [MSHR_W-1:0] rob_fill_mshr;
  input logic rob_fill_err;
  input logic wr_take;
  input logic [LINE_ID_W-1:0] cache_wr_line;
  input logic [LINE_ID_W-1:0] cache_wr_row;
  input logic cache_tag_free_valid;
  input logic [DOMAIN_W-1:0] cache_tag_free_domain;
  input logic alloc_valid;
  input logic [MSHR_W-1:0] alloc_id;
  input logic [LINE_ADDR_W-1:0] s1_laddr;
  input logic [DOMAIN_W-1:0] s1_domain;
  input logic inst_done;
  input logic [LINE_ADDR_W-1:0] inst_laddr;
  input logic [CACHE_WAYS-1:0] inst_we;
  input logic [MSHR_W-1:0] inst_mshr;
  input logic free_now;
  input logic [MSHR_W-1:0] free_mshr;
  input logic [2:0] sweep_state;
  input logic [LINE_ADDR_W-1:0] walk_lo;
  input logic [ADDR_W-1:0] walk_hi;
  input logic s1_valid;
  input logic hold_valid;
  input logic [2:0] read_count;
  input logic [NUM_DOMAINS*3-1:0] outq_reserved;
  input logic cache_wr_valid;
  input logic [NUM_MSHRS-1:0] mshr_busy;
  input logic [NUM_MSHRS-1:0] mshr_filled;
  input logic [NUM_MSHRS-1:0] mshr_failed;
  input logic [NUM_MSHRS-1:0] mshr_marked;
  input logic [NUM_MSHRS*LINE_ADDR_W-1:0] mshr_laddr;
  input logic [NUM_MSHRS*DOMAIN_W-1:0] mshr_owner;
  input logic e1_valid;
  input logic e1_head;
  input logic e1_last;
  input logic e1_failed;
  input logic [LINE_ADDR_W-1:0] e1_laddr;
  input logic [CACHE_WAYS-1:0] e1_mask;
  input logic cur_valid;
  input logic [MSHR_W-1:0] cur_mshr;
  input logic free_any;
  input logic [MSHR_W-1:0] free_id;
  input logic [MSHR_W-1:0] fill_queue_mem[NUM_MSHRS];
  input logic [MSHR_W-1:0] fill_queue_rd_ptr;
  input logic [MSHR_W-1:0] fill_queue_wr_ptr;
  input logic [MSHR_W:0] fill_queue_used;
  input logic [RQ_W-1:0] read_queue_mem[RQ_DEPTH];
  input logic [1:0] read_queue_rd_ptr;
  input logic [1:0] read_queue_wr_ptr;
  input logic [CACHE_SETS*6-1:0] lru;
  input logic [MSHR_W:0] mark_step;
  input logic [1:0] mark_tail;
  input logic mark_check;
  input logic mark_valid;
  input logic [MSHR_W-1:0] mark_id;
  input logic [MSHR_W-1:0] mark_index_q;
  input logic [LINE_ADDR_W-1:0] mark_line_q;
  input logic [DOMAIN_W-1:0] hold_domain;
  input logic [LINE_ADDR_W-1:0] hold_laddr;
  input logic [LINE_ID_W-1:0] hold_line;
  input logic [LINE_ID_W-1:0] hold_row;
  input logic [LINE_ID_W-1:0] s1_line;
  input logic [LINE_ID_W-1:0] s1_row;
  input logic s2_write;
  input logic [DOMAIN_W-1:0] s2_domain;
  input logic [LINE_ID_W-1:0] s2_line;
  input logic [LINE_ID_W-1:0] s2_row;
  input logic [NUM_DOMAINS*3-1:0] outq_ready;
  input logic [NUM_DOMAINS*2-1:0] outq_rd_ptr;
  input logic [NUM_DOMAINS*2-1:0] outq_wr_ptr;
  input logic [NUM_DOMAINS*OQ_DEPTH*OQ_META_W-1:0] outq_meta;
  input logic [DOMAIN_W-1:0] out_domain;
  input logic [WAITER_REC-1:0] waiter_mem[NUM_MSHRS*MSHR_WAITERS];
  input logic [WAITER_REC-1:0] waiter_rdata;
  input logic [NUM_MSHRS*WCOUNT_W-1:0] mshr_count;
  input logic [WCOUNT_W-1:0] cur_next;
  input logic [WCOUNT_W-1:0] cur_count;

  // Open lookups per reorder line
  logic [ROB_LINES-1:0] open;
  logic [DOMAIN_W-1:0] line_domain[ROB_LINES];
  logic [LINE_ADDR_W-1:0] line_laddr[ROB_LINES];
  logic [LINE_ID_W-1:0] line_row[ROB_LINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      if (rd_take) open[cache_rd_line] <= 1'b0;
      if (wr_take) open[cache_wr_line] <= 1'b0;
      if (lookup_take) open[rob_lookup_line] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_take) begin
      line_domain[rob_lookup_line] <= rob_lookup_domain;
      line_laddr[rob_lookup_line]  <= rob_lookup_laddr;
      line_row[rob_lookup_line]    <= rob_lookup_row;
    end
  end

  // Each lookup gets one read or one write, with its own line, row and domain
  a_rd_answer:      assert property (@(posedge clk) disable iff (!rst_n)
                                     rd_take |-> open[cache_rd_line] &&
                                                 cache_rd_domain == line_domain[cache_rd_line] &&
                                                 cache_rd_laddr == line_laddr[cache_rd_line] &&
                                                 cache_rd_row == line_row[cache_rd_line]);
  a_wr_answer:      assert property (@(posedge clk) disable iff (!rst_n)
                                     wr_take |-> open[cache_wr_line] && cache_wr_row == line_row[cache_wr_line]);
  a_one_answer:     assert property (@(posedge clk) disable iff (!rst_n)
                                     !(rd_take && wr_take && cache_rd_line == cache_wr_line));

  // No lookup is left open once the cache holds none
  logic holds_none;

  assign holds_none = !s1_valid && !hold_valid && read_count == '0 && outq_reserved == '0 && !cache_wr_valid &&
                      mshr_busy == '0;

  a_none_left:      assert property (@(posedge clk) disable iff (!rst_n) holds_none |-> open == '0);

  // Fill reads out and their beats
  logic [NUM_MSHRS-1:0] fill_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait <= '0;
    end else begin
      if (rob_fill_valid) fill_wait[rob_fill_mshr] <= 1'b0;
      if (rd_take && cache_rd_fill) fill_wait[cache_rd_mshr] <= 1'b1;
    end
  end

  a_fill_read_once: assert property (@(posedge clk) disable iff (!rst_n)
                                     (rd_take && cache_rd_fill) |-> !fill_wait[cache_rd_mshr]);

  // Tag return for the domain of the line written
  logic [DOMAIN_W-1:0] wr_taken_domain;

  always_ff @(posedge clk) wr_taken_domain <= line_domain[cache_wr_line];

  a_tag_owner:      assert property (@(posedge clk) disable iff (!rst_n)
                                     cache_tag_free_valid |-> cache_tag_free_domain == wr_taken_domain);

  // MSHRs held from allocation to free, and swept when the walk begins
  logic walk_begin;
  logic [NUM_MSHRS-1:0] held;
  logic [NUM_MSHRS-1:0] filled;
  logic [NUM_MSHRS-1:0] failed;
  logic [NUM_MSHRS-1:0] swept;
  logic [LINE_ADDR_W-1:0] held_laddr[NUM_MSHRS];
  logic [DOMAIN_W-1:0] held_owner[NUM_MSHRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_begin <= 1'b0;
      held       <= '0;
      filled     <= '0;
      failed     <= '0;
      swept      <= '0;
    end else begin
      walk_begin <= sweep_state == ST_BOUNDS;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (walk_begin && held[m] && held_laddr[m] >= walk_lo &&
            {{(ADDR_W - LINE_ADDR_W) {1'b0}}, held_laddr[m]} < walk_hi) begin
          swept[m] <= 1'b1;
        end
      end
      if (rob_fill_valid) begin
        filled[rob_fill_mshr] <= 1'b1;
        failed[rob_fill_mshr] <= rob_fill_err;
      end
      if (free_now) held[free_mshr] <= 1'b0;
      if (alloc_valid) begin
        held[alloc_id]   <= 1'b1;
        filled[alloc_id] <= 1'b0;
        failed[alloc_id] <= 1'b0;
        swept[alloc_id]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      held_laddr[alloc_id] <= s1_laddr;
      held_owner[alloc_id] <= s1_domain;
    end
  end

  logic [CACHE_WAYS-1:0] inst_allowed;

  assign inst_allowed = regs_d_way_mask[held_owner[inst_mshr]*CACHE_WAYS+:CACHE_WAYS];

  // An install is the error-free fill of a held, unswept MSHR of its line,
  // into one way of the allocating domain's mask
  a_alloc_unheld:   assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !held[alloc_id]);
  a_install_fill:   assert property (@(posedge clk) disable iff (!rst_n)
                                     inst_done |-> held[inst_mshr] && filled[inst_mshr] &&
                                                   held_laddr[inst_mshr] == inst_laddr);
  a_install_ok:     assert property (@(posedge clk) disable iff (!rst_n) inst_done |-> !failed[inst_mshr]);
  a_install_swept:  assert property (@(posedge clk) disable iff (!rst_n) inst_done |-> !swept[inst_mshr]);
  a_install_way:    assert property (@(posedge clk) disable iff (!rst_n)
                                     inst_done |-> $onehot(inst_we) && (inst_we & ~inst_allowed) == '0);
  a_free_held:      assert property (@(posedge clk) disable iff (!rst_n)
                                     free_now |-> held[free_mshr] && filled[free_mshr]);

  // Invariants of the install proof: RTL MSHRs match the shadow, a held MSHR
  // is in exactly one place, marks of swept MSHRs are on their way, and each
  // set's LRU bits order its ways
  logic [NUM_MSHRS-1:0] queued;
  logic [NUM_MSHRS-1:0] queued_twice;
  logic [NUM_MSHRS-1:0] read_out;
  logic [NUM_MSHRS-1:0] read_twice;
  logic [NUM_MSHRS-1:0] entry_ok;
  logic [NUM_MSHRS-1:0] place_ok;
  logic [NUM_MSHRS-1:0] mark_ok;
  logic [NUM_MSHRS-1:0] in_engine;
  logic [CACHE_SETS-1:0] lru_ok;
  logic [MSHR_W-1:0] fill_slot;
  logic [1:0] read_slot;
  logic [RQ_W-1:0] read_entry;

  function automatic int pair(int a, int b);
    return (a == 0) ? b - 1 : (a == 1) ? b + 1 : 5;
  endfunction

  always_comb begin
    queued       = '0;
    queued_twice = '0;
    read_out     = '0;
    read_twice   = '0;
    for (int k = 0; k < NUM_MSHRS; k++) begin
      fill_slot = fill_queue_rd_ptr + k[MSHR_W-1:0];
      if (k < fill_queue_used) begin
        if (queued[fill_queue_mem[fill_slot]]) queued_twice[fill_queue_mem[fill_slot]] = 1'b1;
        queued[fill_queue_mem[fill_slot]] = 1'b1;
      end
    end
    for (int k = 0; k < RQ_DEPTH; k++) begin
      read_slot  = read_queue_rd_ptr + k[1:0];
      read_entry = read_queue_mem[read_slot];
      if (k < read_count && read_entry[MSHR_W]) begin
        if (read_out[read_entry[MSHR_W-1:0]]) read_twice[read_entry[MSHR_W-1:0]] = 1'b1;
        read_out[read_entry[MSHR_W-1:0]] = 1'b1;
      end
    end
    for (int m = 0; m < NUM_MSHRS; m++) begin
      in_engine[m] = e1_valid && inst_mshr == m;
      entry_ok[m]  = !held[m] || (held_laddr[m] == mshr_laddr[m*LINE_ADDR_W+:LINE_ADDR_W] &&
                                  held_owner[m] == mshr_owner[m*DOMAIN_W+:DOMAIN_W]);
      place_ok[m]  = !queued_twice[m] && !read_twice[m] &&
                     (held[m] && filled[m] ? queued[m] != in_engine[m] && !read_out[m] && !fill_wait[m] :
                      held[m]              ? !queued[m] && !in_engine[m] && read_out[m] != fill_wait[m] :
                                             !queued[m] && !in_engine[m] && !read_out[m] && !fill_wait[m]);
      mark_ok[m]   = !(held[m] && swept[m] && !mshr_marked[m]) ||
                     (sweep_state == ST_WALK && held_laddr[m] >= walk_lo &&
                      {{(ADDR_W - LINE_ADDR_W) {1'b0}}, held_laddr[m]} < walk_hi &&
                      ((!mark_step[MSHR_W] && mark_step[MSHR_W-1:0] <= m) ||
                       (mark_check && mark_index_q == m && mark_line_q == held_laddr[m]) ||
                       (mark_valid && mark_id == m)));
    end
    for (int t = 0; t < CACHE_SETS; t++) begin
      lru_ok[t] = 1'b1;
      for (int a = 0; a < 2; a++) begin
        for (int b = a + 1; b < 3; b++) begin
          for (int c = b + 1; c < 4; c++) begin
            if (lru[t*6+pair(a, b)] == lru[t*6+pair(b, c)] && lru[t*6+pair(a, c)] != lru[t*6+pair(a, b)]) begin
              lru_ok[t] = 1'b0;
            end
          end
        end
      end
    end
  end

  l_queues:     assert property (@(posedge clk) disable iff (!rst_n)
                                 fill_queue_used <= NUM_MSHRS &&
                                 fill_queue_wr_ptr == fill_queue_rd_ptr + fill_queue_used[MSHR_W-1:0] &&
                                 read_count <= RQ_DEPTH && read_queue_wr_ptr == read_queue_rd_ptr + read_count[1:0]);
  l_busy:       assert property (@(posedge clk) disable iff (!rst_n) held == mshr_busy);
  l_filled:     assert property (@(posedge clk) disable iff (!rst_n) filled == mshr_filled && failed == mshr_failed);
  l_entry:      assert property (@(posedge clk) disable iff (!rst_n) &entry_ok);
  l_place:      assert property (@(posedge clk) disable iff (!rst_n) &place_ok);
  l_free_pick:  assert property (@(posedge clk) disable iff (!rst_n) free_any |-> !held[free_id]);
  l_engine:     assert property (@(posedge clk) disable iff (!rst_n)
                                 e1_valid ? held[inst_mshr] && filled[inst_mshr] && cur_valid == !e1_last &&
                                            (!cur_valid || cur_mshr == inst_mshr) :
                                            !cur_valid);
  l_head:       assert property (@(posedge clk) disable iff (!rst_n)
                                 e1_valid |-> e1_failed == failed[inst_mshr] &&
                                                           e1_laddr == held_laddr[inst_mshr] && e1_mask == inst_allowed);
  l_mark:       assert property (@(posedge clk) disable iff (!rst_n) &mark_ok);
  l_mark_tail:  assert property (@(posedge clk) disable iff (!rst_n)
                                 sweep_state != ST_WALK ? !mark_check && !mark_valid :
                                 !mark_step[MSHR_W]     ? mark_tail == 2'd3 :
                                 mark_step == NUM_MSHRS && (!mark_check || mark_tail == 2'd3) &&
                                 (!mark_valid || mark_tail >= 2'd2));
  l_walk_begin: assert property (@(posedge clk) disable iff (!rst_n) walk_begin |-> sweep_state == ST_WALK && mark_step == '0);
  l_lru:        assert property (@(posedge clk) disable iff (!rst_n) &lru_ok);

  // Invariants of the induction, lookups: every open lookup is in exactly one
  // place with its own fields, and the output queues count their reservations
  logic [3:0] line_count[ROB_LINES];
  logic [ROB_LINES-1:0] count_ok;
  logic fields_ok;
  logic [NUM_DOMAINS-1:0] outq_ok;
  logic [NUM_MSHRS-1:0] list_ok;
  logic [OQ_ENTRY_W-1:0] oq_slot;
  logic [OQ_META_W-1:0] oq_entry;
  logic [RQ_W-1:0] rq_entry;
  logic [WAITER_REC-1:0] waiter;
  logic [LINE_ID_W-1:0] entry_line;
  logic [WCOUNT_W-1:0] first_open;
  logic [WCOUNT_W-1:0] list_count;

  always_comb begin
    for (int l = 0; l < ROB_LINES; l++) line_count[l] = '0;
    fields_ok = 1'b1;

    if (hold_valid) begin
      line_count[hold_line] = line_count[hold_line] + 1'b1;
      if (hold_domain != line_domain[hold_line] || hold_laddr != line_laddr[hold_line] ||
          hold_row != line_row[hold_line]) fields_ok = 1'b0;
    end
    if (s1_valid) begin
      line_count[s1_line] = line_count[s1_line] + 1'b1;
      if (s1_domain != line_domain[s1_line] || s1_laddr != line_laddr[s1_line] || s1_row != line_row[s1_line]) begin
        fields_ok = 1'b0;
      end
    end
    if (s2_write) begin
      line_count[s2_line] = line_count[s2_line] + 1'b1;
      if (s2_domain != line_domain[s2_line] || s2_row != line_row[s2_line]) fields_ok = 1'b0;
    end

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int k = 0; k < OQ_DEPTH; k++) begin
        oq_slot    = {d[DOMAIN_W-1:0], outq_rd_ptr[d*2+:2] + k[1:0]};
        oq_entry   = outq_meta[oq_slot*OQ_META_W+:OQ_META_W];
        entry_line = oq_entry[OQ_META_W-1-:LINE_ID_W];
        if (k < outq_ready[d*3+:3]) begin
          line_count[entry_line] = line_count[entry_line] + 1'b1;
          if (d != line_domain[entry_line] || oq_entry[LINE_ID_W:1] != line_row[entry_line]) fields_ok = 1'b0;
        end
      end
    end
    if (cache_wr_valid) begin
      line_count[cache_wr_line] = line_count[cache_wr_line] + 1'b1;
      if (out_domain != line_domain[cache_wr_line] || cache_wr_row != line_row[cache_wr_line]) fields_ok = 1'b0;
    end

    for (int k = 0; k < RQ_DEPTH; k++) begin
      rq_entry   = read_queue_mem[read_queue_rd_ptr+k[1:0]];
      entry_line = rq_entry[MSHR_W+1+LINE_ID_W+:LINE_ID_W];
      if (k < read_count) begin
        line_count[entry_line] = line_count[entry_line] + 1'b1;
        if (rq_entry[RQ_W-1-:DOMAIN_W] != line_domain[entry_line] ||
            rq_entry[MSHR_W+1+2*LINE_ID_W+:LINE_ADDR_W] != line_laddr[entry_line] ||
            rq_entry[MSHR_W+1+:LINE_ID_W] != line_row[entry_line]) fields_ok = 1'b0;
      end
    end

    for (int m = 0; m < NUM_MSHRS; m++) begin
      list_count = mshr_count[m*WCOUNT_W+:WCOUNT_W];
      first_open = (cur_valid && cur_mshr == m) ? cur_next : (e1_valid && inst_mshr == m) ? list_count : 1;
      for (int j = 1; j < MSHR_WAITERS; j++) begin
        waiter     = waiter_mem[m*MSHR_WAITERS+j];
        entry_line = waiter[LINE_ID_W+:LINE_ID_W];
        if (held[m] && j < list_count && j >= first_open) begin
          line_count[entry_line] = line_count[entry_line] + 1'b1;
          if (waiter[WAITER_REC-1-:DOMAIN_W] != line_domain[entry_line] || waiter[LINE_ID_W-1:0] != line_row[entry_line] ||
              held_laddr[m] != line_laddr[entry_line]) fields_ok = 1'b0;
        end
      end
      list_ok[m] = !held[m] || (list_count >= 1 && list_count <= MSHR_WAITERS);
    end
    entry_line = waiter_rdata[LINE_ID_W+:LINE_ID_W];
    if (e1_valid && !e1_head) begin
      line_count[entry_line] = line_count[entry_line] + 1'b1;
      if (waiter_rdata[WAITER_REC-1-:DOMAIN_W] != line_domain[entry_line] ||
          waiter_rdata[LINE_ID_W-1:0] != line_row[entry_line] || held_laddr[inst_mshr] != line_laddr[entry_line]) begin
        fields_ok = 1'b0;
      end
    end

    for (int l = 0; l < ROB_LINES; l++) count_ok[l] = line_count[l] == {3'b000, open[l]};
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      outq_ok[d] = outq_reserved[d*3+:3] <= OQ_DEPTH && outq_ready[d*3+:3] <= OQ_DEPTH &&
                   outq_wr_ptr[d*2+:2] == outq_rd_ptr[d*2+:2] + outq_ready[d*3+:2] &&
                   outq_reserved[d*3+:3] == outq_ready[d*3+:3] + (s2_write && s2_domain == d);
    end
  end

  l_open:       assert property (@(posedge clk) disable iff (!rst_n) &count_ok);
  l_fields:     assert property (@(posedge clk) disable iff (!rst_n) fields_ok);
  l_outq:       assert property (@(posedge clk) disable iff (!rst_n) &outq_ok);
  l_lists:      assert property (@(posedge clk) disable iff (!rst_n) &list_ok);
  l_cursor:     assert property (@(posedge clk) disable iff (!rst_n)
                                 cur_valid |-> cur_count == mshr_count[cur_mshr*WCOUNT_W+:WCOUNT_W] &&
                                               cur_next >= 1 && cur_next < cur_count);

endmodule

bind emp_cache emp_cache_answer_chk u_cache_answer_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_d_way_mask      (regs_d_way_mask),
    .lookup_take          (rob_lookup_valid && cache_lookup_ready),
    .rob_lookup_domain    (rob_lookup_domain),
    .rob_lookup_laddr     (rob_lookup_laddr),
    .rob_lookup_line      (rob_lookup_line),
    .rob_lookup_row       (rob_lookup_row),
    .rd_take              (cache_rd_valid && rob_cache_rd_ready),
    .cache_rd_domain      (cache_rd_domain),
    .cache_rd_laddr       (cache_rd_laddr),
    .cache_rd_line        (cache_rd_line),
    .cache_rd_row         (cache_rd_row),
    .cache_rd_fill        (cache_rd_fill),
    .cache_rd_mshr        (cache_rd_mshr),
    .rob_fill_valid       (rob_fill_valid),
    .rob_fill_mshr        (rob_fill_mshr),
    .rob_fill_err         (rob_fill_err),
    .wr_take              (cache_wr_valid && rob_cache_wr_ready),
    .cache_wr_line        (cache_wr_line),
    .cache_wr_row         (cache_wr_row),
    .cache_tag_free_valid (cache_tag_free_valid),
    .cache_tag_free_domain(cache_tag_free_domain),
    .alloc_valid          (alloc_valid),
    .alloc_id             (alloc_id),
    .s1_laddr             (s1_laddr),
    .s1_domain            (s1_domain),
    .inst_done            (inst_done),
    .inst_laddr           (inst_laddr),
    .inst_we              (u_lookup.inst_we),
    .inst_mshr            (u_mshr.e1_mshr),
    .free_now             (u_mshr.free_now),
    .free_mshr            (u_mshr.e1_mshr),
    .sweep_state          (u_sweep.state),
    .walk_lo              (walk_lo),
    .walk_hi              (walk_hi),
    .s1_valid             (u_lookup.s1_valid),
    .hold_valid           (u_lookup.hold_valid),
    .read_count           (rdq_count),
    .outq_reserved        (u_outq.reserved),
    .cache_wr_valid       (cache_wr_valid),
    .mshr_busy            (u_mshr.busy),
    .mshr_filled          (u_mshr.filled),
    .mshr_failed          (u_mshr.failed),
    .mshr_marked          (u_mshr.marked),
    .mshr_laddr           (u_mshr.laddr),
    .mshr_owner           (u_mshr.owner_domain),
    .e1_valid             (u_mshr.e1_valid),
    .e1_head              (u_mshr.e1_head),
    .e1_last              (u_mshr.e1_last),
    .e1_failed            (u_mshr.e1_failed),
    .e1_laddr             (u_mshr.e1_laddr),
    .e1_mask              (u_mshr.e1_mask),
    .cur_valid            (u_mshr.cur_valid),
    .cur_mshr             (u_mshr.cur_mshr),
    .free_any             (u_mshr.free_any),
    .free_id              (u_mshr.free_id),
    .fill_queue_mem       (u_mshr.u_fill_queue.mem),
    .fill_queue_rd_ptr    (u_mshr.u_fill_queue.rd_ptr),
    .fill_queue_wr_ptr    (u_mshr.u_fill_queue.wr_ptr),
    .fill_queue_used      (u_mshr.u_fill_queue.used),
    .read_queue_mem       (u_read_queue.mem),
    .read_queue_rd_ptr    (u_read_queue.rd_ptr),
    .read_queue_wr_ptr    (u_read_queue.wr_ptr),
    .lru                  (u_lookup.lru_q),
    .mark_step            (u_sweep.mark_step),
    .mark_tail            (u_sweep.mark_tail),
    .mark_check           (u_sweep.mark_check),
    .mark_valid           (mark_valid),
    .mark_id              (mark_id),
    .mark_index_q         (u_sweep.mark_index_q),
    .mark_line_q          (u_sweep.mark_line_q),
    .hold_domain          (u_lookup.hold_domain),
    .hold_laddr           (u_lookup.hold_laddr),
    .hold_line            (u_lookup.hold_line),
    .hold_row             (u_lookup.hold_row),
    .s1_line              (s1_line),
    .s1_row               (s1_row),
    .s2_write             (s2_write),
    .s2_domain            (s2_domain),
    .s2_line              (s2_line),
    .s2_row               (s2_row),
    .outq_ready           (u_outq.ready_cnt),
    .outq_rd_ptr          (u_outq.rd_ptr),
    .outq_wr_ptr          (u_outq.wr_ptr),
    .outq_meta            (u_outq.meta),
    .out_domain           (u_outq.out_domain),
    .waiter_mem           (u_mshr.u_waiter_ram.g_flop.mem),
    .waiter_rdata         (u_mshr.waiter_rdata),
    .mshr_count           (u_mshr.count),
    .cur_next             (u_mshr.cur_next),
    .cur_count            (u_mshr.cur_count)
);

// Invalidation offers: one slot at a time, taken only while the sweep is
// idle, each answered by exactly one done pulse within the walk bound
module emp_cache_inval_chk (
    clk,
    rst_n,
    regs_inval_valid,
    cache_inval_ready,
    regs_inval_slot,
    regs_inval_first,
    regs_inval_last,
    cache_inval_done,
    regs_s_inval_pending,
    sweep_slot
);

  `include "emp_defs.vh"

  // Four cycles a set when lookups never pause, then the last marks
  localparam int SWEEP_LIMIT = 4 * CACHE_SETS + NUM_MSHRS + 16;

  input logic clk;
  input logic rst_n;
  input logic regs_inval_valid;
  input logic cache_inval_ready;
  input logic [SLOT_ID_W-1:0] regs_inval_slot;
  input logic [LINE_ADDR_W-1:0] regs_inval_first;
  input logic [LINE_ADDR_W-1:0] regs_inval_last;
  input logic cache_inval_done;
  input logic [NUM_SLOTS-1:0] regs_s_inval_pending;
  input logic [SLOT_ID_W-1:0] sweep_slot;

  wire take = regs_inval_valid && cache_inval_ready;

  logic sweeping;
  int   sweep_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping  <= 1'b0;
      sweep_age <= 0;
    end else begin
      if (take) begin
        sweeping  <= 1'b1;
        sweep_age <= 0;
      end else if (cache_inval_done) begin
        sweeping <= 1'b0;
      end else if (sweeping) begin
        sweep_age <= sweep_age + 1;
      end
    end
  end

  // Handshake
  a_offer_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                   regs_inval_valid && !cache_inval_ready |=>
                                       regs_inval_valid &&
                                       $stable({regs_inval_slot, regs_inval_first, regs_inval_last}))
    else $error("cache: invalidation offer dropped or changed while waiting");
  a_ready_hold:   assert property (@(posedge clk) disable iff (!rst_n)
                                   cache_inval_ready && !regs_inval_valid |=> cache_inval_ready)
    else $error("cache: invalidation ready withdrawn without an offer");
  a_offer_known:  assert property (@(posedge clk) disable iff (!rst_n)
                                   !$isunknown({regs_inval_valid, cache_inval_ready, cache_inval_done}))
    else $error("cache: unknown invalidation handshake");
  a_offer_order:  assert property (@(posedge clk) disable iff (!rst_n)
                                   regs_inval_valid |-> regs_inval_first <= regs_inval_last)
    else $error("cache: invalidation offer ends below its first line");
  a_offer_pend:   assert property (@(posedge clk) disable iff (!rst_n)
                                   regs_inval_valid |-> regs_s_inval_pending[regs_inval_slot])
    else $error("cache: offer of slot %0d, which is not pending", regs_inval_slot);

  // One sweep at a time, one done pulse for each, and its slot pending until then
  a_sweep_busy:   assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !cache_inval_ready)
    else $error("cache: invalidation ready while a sweep runs");
  a_done_taken:   assert property (@(posedge clk) disable iff (!rst_n) cache_inval_done |-> sweeping)
    else $error("cache: done pulse with no offer taken");
  a_done_pulse:   assert property (@(posedge clk) disable iff (!rst_n) cache_inval_done |=> !cache_inval_done)
    else $error("cache: done longer than one cycle");
  a_sweep_slot:   assert property (@(posedge clk) disable iff (!rst_n)
                                   sweeping |-> regs_s_inval_pending[sweep_slot])
    else $error("cache: slot %0d left pending while its sweep runs", sweep_slot);
  a_sweep_bound:  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> sweep_age <= SWEEP_LIMIT)
    else $error("cache: sweep of slot %0d past %0d cycles", sweep_slot, SWEEP_LIMIT);

endmodule

bind emp_cache emp_cache_inval_chk u_cache_inval_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_inval_valid    (regs_inval_valid),
    .cache_inval_ready   (cache_inval_ready),
    .regs_inval_slot     (regs_inval_slot),
    .regs_inval_first    (regs_inval_first),
    .regs_inval_last     (regs_inval_last),
    .cache_inval_done    (cache_inval_done),
    .regs_s_inval_pending(regs_s_inval_pending),
    .sweep_slot          (u_sweep.slot)
);

// Flop copies of set state in the lookup pipeline, and the slot select of
// stage 1, against the state they copy
module emp_cache_copy_chk (
    clk,
    rst_n,
    lookup_take,
    rob_lookup_line,
    rob_lookup_slot,
    s1_valid,
    s1_domain,
    s1_line,
    s1_set,
    s1_slot_sel,
    s1_valid4,
    inst_head,
    inst_set,
    inst_valid4,
    inst_lru,
    valid_q,
    lru_q
);

  `include "emp_defs.vh"

  localparam LRU_W = 6;

  input logic clk;
  input logic rst_n;
  input logic lookup_take;
  input logic [LINE_ID_W-1:0] rob_lookup_line;
  input logic [SLOT_W-1:0] rob_lookup_slot;
  input logic s1_valid;
  input logic [DOMAIN_W-1:0] s1_domain;
  input logic [LINE_ID_W-1:0] s1_line;
  input logic [SET_W-1:0] s1_set;
  input logic [NUM_SLOTS-1:0] s1_slot_sel;
  input logic [CACHE_WAYS-1:0] s1_valid4;
  input logic inst_head;
  input logic [SET_W-1:0] inst_set;
  input logic [CACHE_WAYS-1:0] inst_valid4;
  input logic [LRU_W-1:0] inst_lru;
  input logic [CACHE_SETS*CACHE_WAYS-1:0] valid_q;
  input logic [CACHE_SETS*LRU_W-1:0] lru_q;

  // Slot of each open lookup, by reorder line
  logic [SLOT_W-1:0] line_slot[ROB_LINES];

  always_ff @(posedge clk) begin
    if (lookup_take) line_slot[rob_lookup_line] <= rob_lookup_slot;
  end

  l_s1_valid4:   assert property (@(posedge clk) disable iff (!rst_n)
                                  s1_valid |-> s1_valid4 == valid_q[s1_set*CACHE_WAYS+:CACHE_WAYS]);
  l_inst_state:  assert property (@(posedge clk) disable iff (!rst_n)
                                  inst_head |-> inst_valid4 == valid_q[inst_set*CACHE_WAYS+:CACHE_WAYS] &&
                                                inst_lru == lru_q[inst_set*LRU_W+:LRU_W]);
  a_s1_slot_sel: assert property (@(posedge clk) disable iff (!rst_n)
                                  s1_valid |-> s1_slot_sel == NUM_SLOTS'(1) << {s1_domain, line_slot[s1_line]});

endmodule

bind emp_cache emp_cache_copy_chk u_cache_copy_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .lookup_take    (rob_lookup_valid && cache_lookup_ready),
    .rob_lookup_line(rob_lookup_line),
    .rob_lookup_slot(rob_lookup_slot),
    .s1_valid       (u_lookup.s1_valid),
    .s1_domain      (s1_domain),
    .s1_line        (s1_line),
    .s1_set         (u_lookup.s1_set),
    .s1_slot_sel    (u_lookup.s1_slot_sel),
    .s1_valid4      (u_lookup.s1_valid4),
    .inst_head      (u_mshr.e1_valid && u_mshr.e1_head),
    .inst_set       (u_lookup.inst_set),
    .inst_valid4    (u_lookup.inst_valid4),
    .inst_lru       (u_lookup.inst_lru_q),
    .valid_q        (u_lookup.valid_q),
    .lru_q          (u_lookup.lru_q)
);

// The cache's queues are pushed only with room
module emp_cache_queue_chk (
    clk,
    rst_n,
    in_valid,
    in_ready
);

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic in_ready;

  a_push_room: assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);

endmodule

bind emp_cache_queue emp_cache_queue_chk u_queue_room_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready)
);

bind emp_cache_queue emp_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_queue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
