// Bound checker for the AXI read queue.
module emp_rdq_chk #(
    parameter int NUM_TAGS = 256,
    parameter int NUM_IDS  = 64
) (
    input logic                clk,
    input logic                rst_n,
    input logic                sched_ctl_valid,
    input logic                rdq_ctl_ready,
    input logic [2:0]          sched_ctl_domain,
    input logic [47:0]         sched_ctl_addr,
    input logic [2:0]          sched_ctl_beats,
    input logic [0:0]          sched_ctl_dest,
    input logic [7:0]          sched_ctl_dest_id,
    input logic                rob_burst_valid,
    input logic                rdq_burst_ready,
    input logic [2:0]          rob_burst_domain,
    input logic [47:0]         rob_burst_addr,
    input logic [5:0]          rob_burst_beats,
    input logic [7:0]          rdq_burst_tag,
    input logic [5:0]          axi_arid,
    input logic [47:0]         axi_araddr,
    input logic [7:0]          axi_arlen,
    input logic [2:0]          axi_arsize,
    input logic [1:0]          axi_arburst,
    input logic                axi_arlock,
    input logic [3:0]          axi_arcache,
    input logic [2:0]          axi_arprot,
    input logic                axi_arvalid,
    input logic                axi_arready,
    input logic [5:0]          axi_rid,
    input logic                axi_rlast,
    input logic                axi_rvalid,
    input logic                axi_rready,
    input logic                rdq_desc_valid,
    input logic [4:0]          rdq_desc_dslot,
    input logic                rdq_stage_valid,
    input logic [7:0]          rdq_stage_line,
    input logic                rdq_rob_valid,
    input logic [7:0]          rdq_rob_tag,
    input logic                rdq_rob_last,
    input logic                rdq_tag_free_valid,
    input logic [2:0]          rdq_tag_free_domain,
    input logic                take,
    input logic [5:0]          take_id,
    input logic [7:0]          next_tag,
    input logic [7:0]          free_tag,
    input logic [NUM_TAGS-1:0] tag_free,
    input logic                next_valid,
    input logic                ar_skid_valid,
    input logic [5:0]          ar_skid_id,
    input logic [1:0]          tag_class [NUM_TAGS],
    input logic [7:0]          tag_dest  [NUM_TAGS],
    input logic [7:0]          tag_next  [NUM_TAGS],
    input logic [NUM_IDS-1:0]  id_busy,
    input logic [7:0]          id_head   [NUM_IDS],
    input logic [7:0]          id_tail   [NUM_IDS],
    input logic [5:0]          id_beat   [NUM_IDS]
);

  logic [NUM_TAGS-1:0] in_use;

  // Shadow of the tags handed out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      if (rdq_tag_free_valid) in_use[free_tag] <= 1'b0;
      if (take) in_use[next_tag] <= 1'b1;
    end
  end

  // Reset behaviour, from the first edge on, because a reset held from time
  // zero reaches the flops only at that edge
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  a_reset_quiet: assert property (@(posedge clk) (started && !rst_n) |-> (!axi_arvalid && !axi_rready));
  a_rready_high: assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_rready);

  // Input handshakes hold while waiting
  a_ctl_hold: assert property (@(posedge clk) disable iff (!rst_n)
      (sched_ctl_valid && !rdq_ctl_ready) |=> (sched_ctl_valid &&
      $stable({sched_ctl_domain, sched_ctl_addr, sched_ctl_beats, sched_ctl_dest, sched_ctl_dest_id})));
  a_burst_hold: assert property (@(posedge clk) disable iff (!rst_n)
      (rob_burst_valid && !rdq_burst_ready) |=> (rob_burst_valid &&
      $stable({rob_burst_domain, rob_burst_addr, rob_burst_beats})));
  a_one_take: assert property (@(posedge clk) disable iff (!rst_n) !(rdq_ctl_ready && rdq_burst_ready));

  // Ready only with a tag in hand and the skid entry empty
  a_ready_room: assert property (@(posedge clk) disable iff (!rst_n)
      (rdq_ctl_ready || rdq_burst_ready) |-> (next_valid && !ar_skid_valid));

  // Tags
  a_tag_unused: assert property (@(posedge clk) disable iff (!rst_n) take |-> !in_use[next_tag]);
  a_free_in_use: assert property (@(posedge clk) disable iff (!rst_n)
      rdq_tag_free_valid |-> in_use[free_tag]);

  // AR channel
  a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
      (axi_arvalid && !axi_arready) |=> (axi_arvalid && $stable({axi_arid, axi_araddr, axi_arlen})));
  a_ar_fixed: assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> (axi_arsize == 3'd6 && axi_arburst == 2'b01 && !axi_arlock &&
                       axi_arcache == 4'b0011 && axi_arprot == 3'b000));
  a_ar_align: assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> (axi_araddr[5:0] == 6'd0 && axi_arlen <= 8'd32));
  a_ar_4kb: assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> ({3'b000, axi_araddr[11:6]} + {1'b0, axi_arlen}) <= 9'd63);
  a_skid_behind: assert property (@(posedge clk) disable iff (!rst_n) ar_skid_valid |-> axi_arvalid);

  // Requests leave AR in take order. At most two wait, in AR and skid.
  logic [1:0]  pend_count;
  logic [5:0]  pend_id   [2];
  logic [47:0] pend_addr [2];
  logic [7:0]  pend_len  [2];
  logic        ar_leave;
  logic [1:0]  pend_slot;
  logic [7:0]  take_len;

  assign ar_leave  = axi_arvalid && axi_arready;
  assign pend_slot = pend_count - 2'(ar_leave);
  assign take_len  = (sched_ctl_valid && rdq_ctl_ready) ? 8'(sched_ctl_beats) - 8'd1 : 8'(rob_burst_beats) - 8'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_count <= '0;
    end else begin
      if (ar_leave) begin
        pend_id[0]   <= pend_id[1];
        pend_addr[0] <= pend_addr[1];
        pend_len[0]  <= pend_len[1];
      end
      if (take) begin
        pend_id[pend_slot[0]]   <= take_id;
        pend_addr[pend_slot[0]] <= (sched_ctl_valid && rdq_ctl_ready) ? {sched_ctl_addr[47:6], 6'd0} :
                                                                        {rob_burst_addr[47:6], 6'd0};
        pend_len[pend_slot[0]]  <= take_len;
      end
      pend_count <= pend_count + 2'(take) - 2'(ar_leave);
    end
  end

  a_ar_count: assert property (@(posedge clk) disable iff (!rst_n)
      pend_count == 2'(axi_arvalid) + 2'(ar_skid_valid));
  a_ar_order: assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> (axi_arid == pend_id[0] && axi_araddr == pend_addr[0] && axi_arlen == pend_len[0]));

  // R channel and routing
  a_r_known_id: assert property (@(posedge clk) disable iff (!rst_n)
      (axi_rvalid && axi_rready) |-> id_busy[axi_rid]);
  a_route_onehot: assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({rdq_desc_valid, rdq_stage_valid, rdq_rob_valid}));
  a_free_routed: assert property (@(posedge clk) disable iff (!rst_n)
      rdq_tag_free_valid |-> (rdq_desc_valid || rdq_stage_valid || (rdq_rob_valid && rdq_rob_last)));
  a_free_domain: assert property (@(posedge clk) disable iff (!rst_n)
      (axi_rvalid && axi_rready && axi_rlast) |=> (rdq_tag_free_valid && rdq_tag_free_domain == $past(axi_rid[5:3])));


  // Tag records at issue: ID, order within the ID, class and destination
  localparam logic [1:0] CLASS_DESC  = 2'd0;
  localparam logic [1:0] CLASS_STAGE = 2'd1;
  localparam logic [1:0] CLASS_ROB   = 2'd2;

  // One bit over the tag width, so that all tags in flight on one ID do not
  // wrap the count to zero
  localparam int SEQ_W = $clog2(NUM_TAGS) + 1;

  logic [5:0]       rec_id     [NUM_TAGS];
  logic [1:0]       rec_class  [NUM_TAGS];
  logic [7:0]       rec_dest   [NUM_TAGS];
  logic [SEQ_W-1:0] rec_seq    [NUM_TAGS];
  logic [7:0]       rec_prev   [NUM_TAGS];
  logic [SEQ_W-1:0] issue_seq  [NUM_IDS];
  logic [SEQ_W-1:0] retire_seq [NUM_IDS];
  logic [SEQ_W-1:0] ar_seq     [NUM_IDS];
  logic [5:0]       beat_count [NUM_IDS];
  logic             beat;
  logic [1:0]       take_class;

  logic [SEQ_W-1:0] beat_seq;
  logic [5:0] beat_index;

  assign beat       = axi_rvalid && axi_rready;
  assign beat_seq   = retire_seq[axi_rid];
  assign beat_index = beat_count[axi_rid];
  assign take_class = !(sched_ctl_valid && rdq_ctl_ready) ? CLASS_ROB : (sched_ctl_dest == 1'b0) ? CLASS_DESC : CLASS_STAGE;

  always_ff @(posedge clk) begin
    if (take) begin
      rec_id[next_tag]    <= take_id;
      rec_class[next_tag] <= take_class;
      rec_dest[next_tag]  <= sched_ctl_dest_id;
      rec_seq[next_tag]   <= issue_seq[take_id];
      rec_prev[next_tag]  <= id_tail[take_id];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_seq  <= '{default: '0};
      retire_seq <= '{default: '0};
      ar_seq     <= '{default: '0};
      beat_count <= '{default: '0};
    end else begin
      if (take) issue_seq[take_id] <= issue_seq[take_id] + 1'b1;
      if (axi_arvalid && axi_arready) ar_seq[axi_arid] <= ar_seq[axi_arid] + 1'b1;
      if (beat) begin
        beat_count[axi_rid] <= axi_rlast ? 6'd0 : beat_count[axi_rid] + 6'd1;
        if (axi_rlast) retire_seq[axi_rid] <= retire_seq[axi_rid] + 1'b1;
      end
    end
  end

  // The memory answers only reads it has accepted, as the proof assumes
  a_r_accepted: assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> ar_seq[axi_rid] != retire_seq[axi_rid]);

  // A beat goes to the oldest tag of its ID and frees it on RLAST
  a_beat_owner: assert property (@(posedge clk) disable iff (!rst_n)
      beat |=> in_use[free_tag] && rec_id[free_tag] == $past(axi_rid) &&
               rec_seq[free_tag] == $past(beat_seq));
  a_free_at_last: assert property (@(posedge clk) disable iff (!rst_n)
      rdq_tag_free_valid == $past(beat && axi_rlast));

  // Each beat reaches the destination recorded for its tag
  a_route_class: assert property (@(posedge clk) disable iff (!rst_n)
      beat |=> rdq_desc_valid == (rec_class[free_tag] == CLASS_DESC) &&
               rdq_stage_valid == (rec_class[free_tag] == CLASS_STAGE) &&
               rdq_rob_valid == (rec_class[free_tag] == CLASS_ROB));
  a_route_desc: assert property (@(posedge clk) disable iff (!rst_n)
      rdq_desc_valid |-> rdq_desc_dslot == rec_dest[free_tag][4:0]);
  a_route_stage: assert property (@(posedge clk) disable iff (!rst_n)
      beat |=> !rdq_stage_valid || rdq_stage_line == rec_dest[free_tag] + {2'b00, $past(beat_index)});
  a_route_rob: assert property (@(posedge clk) disable iff (!rst_n)
      beat |=> !rdq_rob_valid || (rdq_rob_tag == free_tag && rdq_rob_last == $past(axi_rlast)));

  // Free bitmap against the tags in use and the prefetched tag
  logic [NUM_TAGS-1:0] next_held;

  always_comb begin
    next_held = '0;
    if (next_valid) next_held[next_tag] = 1'b1;
  end

  a_free_map: assert property (@(posedge clk) disable iff (!rst_n)
      in_use == (~tag_free & ~next_held));
  a_next_reserved: assert property (@(posedge clk) disable iff (!rst_n)
      next_valid |-> !tag_free[next_tag]);

  // Per-ID lists against the shadow counts. An ID's reads in flight are those
  // accepted on AR plus those waiting in AR and the skid entry, and the memory
  // holds the ones accepted and not yet retired.
  logic [NUM_IDS-1:0] id_count_bad;
  logic [NUM_IDS-1:0] id_busy_bad;
  logic [NUM_IDS-1:0] id_head_bad;
  logic [NUM_IDS-1:0] id_tail_bad;
  logic [NUM_IDS-1:0] id_beat_bad;

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      logic [SEQ_W-1:0] length;
      logic [SEQ_W-1:0] waiting;

      length  = issue_seq[i] - retire_seq[i];
      waiting = SEQ_W'(axi_arvalid && axi_arid == 6'(i)) + SEQ_W'(ar_skid_valid && ar_skid_id == 6'(i));
      id_count_bad[i] = length > SEQ_W'(NUM_TAGS) || issue_seq[i] != ar_seq[i] + waiting ||
                        ar_seq[i] - retire_seq[i] > length;
      id_busy_bad[i]  = id_busy[i] != (length != '0);
      id_head_bad[i]  = id_busy[i] && !(in_use[id_head[i]] && rec_id[id_head[i]] == 6'(i) &&
                                        rec_seq[id_head[i]] == retire_seq[i]);
      id_tail_bad[i]  = id_busy[i] && !(in_use[id_tail[i]] && rec_id[id_tail[i]] == 6'(i) &&
                                        rec_seq[id_tail[i]] == issue_seq[i] - 1'b1);
      id_beat_bad[i]  = id_beat[i] != beat_count[i];
    end
  end

  a_id_count: assert property (@(posedge clk) disable iff (!rst_n) id_count_bad == '0)
    else $error("emp_rdq: issued reads and AR transfers disagree for IDs %h", id_count_bad);
  a_id_busy: assert property (@(posedge clk) disable iff (!rst_n) id_busy_bad == '0)
    else $error("emp_rdq: busy flag wrong for IDs %h", id_busy_bad);
  a_id_head: assert property (@(posedge clk) disable iff (!rst_n) id_head_bad == '0)
    else $error("emp_rdq: list head is not the oldest tag for IDs %h", id_head_bad);
  a_id_tail: assert property (@(posedge clk) disable iff (!rst_n) id_tail_bad == '0)
    else $error("emp_rdq: list tail is not the newest tag for IDs %h", id_tail_bad);
  a_id_beat: assert property (@(posedge clk) disable iff (!rst_n) id_beat_bad == '0)
    else $error("emp_rdq: beat count wrong for IDs %h", id_beat_bad);

  // Every tag in use sits in its ID's list at its place in issue order, or is
  // the tag whose free is reported in this cycle, one place behind the head.
  // The first and last places hold the head and tail, and every other place
  // is the link of the tag issued before it on the ID, so no two tags share
  // a place.
  logic [NUM_TAGS-1:0] tag_listed_bad;
  logic [NUM_TAGS-1:0] tag_record_bad;
  logic [NUM_TAGS-1:0] tag_link_bad;
  logic [NUM_TAGS-1:0] tag_first_bad;
  logic [NUM_TAGS-1:0] tag_last_bad;
  logic [NUM_TAGS-1:0] tag_prev_bad;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [5:0]       owner;
      logic [SEQ_W-1:0] place;
      logic [SEQ_W-1:0] length;
      logic             leaving;
      logic [7:0]       link;
      logic [7:0]       prev;
      logic             listed;

      owner   = rec_id[t];
      place   = rec_seq[t] - retire_seq[owner];
      length  = issue_seq[owner] - retire_seq[owner];
      leaving = rdq_tag_free_valid && free_tag == 8'(t);
      listed  = in_use[t] && !leaving;
      link    = tag_next[t];
      prev    = rec_prev[t];
      tag_listed_bad[t] = in_use[t] && !(leaving ? place == '1 : place < length);
      tag_record_bad[t] = in_use[t] && !(tag_class[t] == rec_class[t] && tag_dest[t] == rec_dest[t]);
      tag_link_bad[t]   = listed && place + 1'b1 < length &&
                          !(in_use[link] && rec_id[link] == owner && rec_seq[link] == rec_seq[t] + 1'b1);
      tag_first_bad[t]  = listed && place == '0 && id_head[owner] != 8'(t);
      tag_last_bad[t]   = listed && place + 1'b1 == length && id_tail[owner] != 8'(t);
      tag_prev_bad[t]   = listed && place != '0 &&
                          !(in_use[prev] && tag_next[prev] == 8'(t) && rec_id[prev] == owner &&
                            rec_seq[prev] + 1'b1 == rec_seq[t]);
    end
  end

  a_tag_listed: assert property (@(posedge clk) disable iff (!rst_n) tag_listed_bad == '0)
    else $error("emp_rdq: tags in use outside their ID's list %h", tag_listed_bad);
  a_tag_record: assert property (@(posedge clk) disable iff (!rst_n) tag_record_bad == '0)
    else $error("emp_rdq: class or destination changed for tags %h", tag_record_bad);
  a_tag_link: assert property (@(posedge clk) disable iff (!rst_n) tag_link_bad == '0)
    else $error("emp_rdq: link does not lead to the next tag for tags %h", tag_link_bad);
  a_tag_first: assert property (@(posedge clk) disable iff (!rst_n) tag_first_bad == '0)
    else $error("emp_rdq: oldest tag of its ID is not the list head for tags %h", tag_first_bad);
  a_tag_last: assert property (@(posedge clk) disable iff (!rst_n) tag_last_bad == '0)
    else $error("emp_rdq: newest tag of its ID is not the list tail for tags %h", tag_last_bad);
  a_tag_prev: assert property (@(posedge clk) disable iff (!rst_n) tag_prev_bad == '0)
    else $error("emp_rdq: tag is not the link of the tag issued before it for tags %h", tag_prev_bad);

endmodule

bind emp_rdq emp_rdq_chk #(
    .NUM_TAGS(NUM_TAGS),
    .NUM_IDS (NUM_IDS)
) u_rdq_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sched_ctl_valid    (sched_ctl_valid),
    .rdq_ctl_ready      (rdq_ctl_ready),
    .sched_ctl_domain   (sched_ctl_domain),
    .sched_ctl_addr     (sched_ctl_addr),
    .sched_ctl_beats    (sched_ctl_beats),
    .sched_ctl_dest     (sched_ctl_dest),
    .sched_ctl_dest_id  (sched_ctl_dest_id),
    .rob_burst_valid    (rob_burst_valid),
    .rdq_burst_ready    (rdq_burst_ready),
    .rob_burst_domain   (rob_burst_domain),
    .rob_burst_addr     (rob_burst_addr),
    .rob_burst_beats    (rob_burst_beats),
    .rdq_burst_tag      (rdq_burst_tag),
    .axi_arid           (axi_arid),
    .axi_araddr         (axi_araddr),
    .axi_arlen          (axi_arlen),
    .axi_arsize         (axi_arsize),
    .axi_arburst        (axi_arburst),
    .axi_arlock         (axi_arlock),
    .axi_arcache        (axi_arcache),
    .axi_arprot         (axi_arprot),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_rid            (axi_rid),
    .axi_rlast          (axi_rlast),
    .axi_rvalid         (axi_rvalid),
    .axi_rready         (axi_rready),
    .rdq_desc_valid     (rdq_desc_valid),
    .rdq_desc_dslot     (rdq_desc_dslot),
    .rdq_stage_valid    (rdq_stage_valid),
    .rdq_stage_line     (rdq_stage_line),
    .rdq_rob_valid      (rdq_rob_valid),
    .rdq_rob_tag        (rdq_rob_tag),
    .rdq_rob_last       (rdq_rob_last),
    .rdq_tag_free_valid (rdq_tag_free_valid),
    .rdq_tag_free_domain(rdq_tag_free_domain),
    .take               (take),
    .take_id            (take_id),
    .next_tag           (next_tag),
    .free_tag           (free_tag),
    .tag_free           (tag_free),
    .next_valid         (next_valid),
    .ar_skid_valid      (ar_skid_valid),
    .ar_skid_id         (ar_skid_id),
    .tag_class          (tag_class),
    .tag_dest           (tag_dest),
    .tag_next           (tag_next),
    .id_busy            (id_busy),
    .id_head            (id_head),
    .id_tail            (id_tail),
    .id_beat            (id_beat)
);
