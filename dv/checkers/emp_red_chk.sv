// Handshake and bookkeeping assertions for emp_red.
module emp_red_chk (
    clk,
    rst_n,
    deq_chunk_valid,
    red_chunk_ready,
    deq_chunk_data,
    deq_chunk_meta,
    deq_chunk_index,
    deq_chunk_last,
    red_out_valid,
    wr_out_ready,
    red_out_data,
    red_out_group,
    red_out_last,
    red_out_meta,
    event_count,
    event_pop,
    claim,
    slot_open,
    claim_push,
    claim_room,
    free_valid,
    free_ptr,
    slot_claimed,
    direct_valid,
    direct_slot,
    copy_valid,
    direct_next,
    part_out,
    copy_read,
    copy_grant_slot0,
    copy_grant_slot1,
    older,
    acc_write,
    result_addr,
    bank_raddr,
    bank_we,
    bank_waddr,
    buf_we,
    buf_waddr
);

  `include "emp_defs.vh"

  localparam int EVENT_CNT_W = 4;
  localparam int FIN_SLOTS   = 2;
  localparam int ACC_ADDR_W  = DOMAIN_W + CHUNK_ID_W;
  localparam int FWD_ADDR_W  = 2 + ACC_ADDR_W;
  localparam int BUF_ADDR_W  = 1 + CHUNK_ID_W;
  localparam int FIN_SUBS    = CHUNK_W / FIN_W;
  localparam int BUF_BANKS   = PARTIALS * FIN_SUBS;

  input logic                             clk;
  input logic                             rst_n;
  input logic                             deq_chunk_valid;
  input logic                             red_chunk_ready;
  input logic [CHUNK_W-1:0]               deq_chunk_data;
  input logic [RM_W-1:0]                  deq_chunk_meta;
  input logic [CHUNK_ID_W-1:0]            deq_chunk_index;
  input logic                             deq_chunk_last;
  input logic                             red_out_valid;
  input logic                             wr_out_ready;
  input logic [FIN_W-1:0]                 red_out_data;
  input logic [FIN_GROUP_W-1:0]           red_out_group;
  input logic                             red_out_last;
  input logic [RM_W-1:0]                  red_out_meta;
  input logic [EVENT_CNT_W-1:0]           event_count;
  input logic                             event_pop;
  input logic                             claim;
  input logic                             slot_open;
  input logic                             claim_push;
  input logic                             claim_room;
  input logic                             free_valid;
  input logic                             free_ptr;
  input logic [FIN_SLOTS-1:0]             slot_claimed;
  input logic                             direct_valid;
  input logic                             direct_slot;
  input logic [PARTIALS-1:0]              copy_valid;
  input logic                             direct_next;
  input logic [1:0]                       part_out;
  input logic [PARTIALS-1:0]              copy_read;
  input logic [PARTIALS-1:0]              copy_grant_slot0;
  input logic [PARTIALS-1:0]              copy_grant_slot1;
  input logic                             older;
  input logic                             acc_write;
  input logic [FWD_ADDR_W-1:0]            result_addr;
  input logic [PARTIALS*ACC_ADDR_W-1:0]   bank_raddr;
  input logic [PARTIALS-1:0]              bank_we;
  input logic [PARTIALS*ACC_ADDR_W-1:0]   bank_waddr;
  input logic [BUF_BANKS-1:0]             buf_we;
  input logic [BUF_BANKS*BUF_ADDR_W-1:0]  buf_waddr;

  // Input held while waiting (environment rule)
  property p_in_hold;
    @(posedge clk) disable iff (!rst_n)
      deq_chunk_valid && !red_chunk_ready |=> deq_chunk_valid &&
        $stable(deq_chunk_meta) && $stable(deq_chunk_index) && $stable(deq_chunk_last) && $stable(deq_chunk_data);
  endproperty
  a_in_hold: assume property (p_in_hold);

  // Output held while waiting
  property p_out_hold;
    @(posedge clk) disable iff (!rst_n)
      red_out_valid && !wr_out_ready |=> red_out_valid &&
        $stable(red_out_data) && $stable(red_out_group) && $stable(red_out_last) && $stable(red_out_meta);
  endproperty
  a_out_hold: assert property (p_out_hold);

  // Groups of a bag go out in order, and the stream restarts at zero
  logic [FIN_GROUP_W-1:0] next_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_group <= '0;
    else if (red_out_valid && wr_out_ready) next_group <= red_out_last ? '0 : red_out_group + 1'b1;
  end

  a_group_order: assert property (@(posedge clk) disable iff (!rst_n)
      red_out_valid |-> red_out_group == next_group);

  // Known control outputs
  a_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({red_out_valid, red_chunk_ready}));

  // Event and claim queues never overflow, a slot is claimed only when free
  a_event_bound: assert property (@(posedge clk) disable iff (!rst_n) event_count <= 4'd8);
  a_event_pop: assert property (@(posedge clk) disable iff (!rst_n) event_pop |-> event_count != 4'd0);
  a_claim_free: assert property (@(posedge clk) disable iff (!rst_n) claim |-> slot_open);
  a_claim_room: assert property (@(posedge clk) disable iff (!rst_n) claim_push |-> claim_room);

  // The finisher frees only a claimed slot, in turn
  a_free_claimed: assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> slot_claimed[free_ptr]);

  // A finish buffer bank takes a copy or a direct chunk, never both
  a_buf_port: assert property (@(posedge clk) disable iff (!rst_n)
      direct_next |-> !copy_read[part_out]);

  // Accumulator write copies match the adder output stage
  for (genvar part = 0; part < PARTIALS; part++) begin : g_bank_copy
    a_bank_we: assert property (@(posedge clk) disable iff (!rst_n)
        bank_we[part] == (acc_write && result_addr[FWD_ADDR_W-1:ACC_ADDR_W] == part));
    a_bank_waddr: assert property (@(posedge clk) disable iff (!rst_n)
        bank_waddr[part*ACC_ADDR_W +: ACC_ADDR_W] == result_addr[ACC_ADDR_W-1:0]);
  end

  // Finish buffer write port of each partial, rebuilt from the copy and
  // direct write state registered a cycle before
  logic [1:0]            direct_part;
  logic [CHUNK_ID_W-1:0] direct_chunk;
  logic [PARTIALS-1:0]   copy_slot;
  logic [CHUNK_ID_W-1:0] copy_index [PARTIALS];

  always_ff @(posedge clk) begin
    direct_part  <= part_out;
    direct_chunk <= result_addr[CHUNK_ID_W-1:0];
    for (int part = 0; part < PARTIALS; part++) begin
      copy_slot[part]  <= (older ? copy_grant_slot1[part] : copy_grant_slot0[part]) ? older : !older;
      copy_index[part] <= bank_raddr[part*ACC_ADDR_W +: CHUNK_ID_W];
    end
  end

  for (genvar part = 0; part < PARTIALS; part++) begin : g_buf_copy
    wire                  write = copy_valid[part] || (direct_valid && direct_part == part);
    wire [BUF_ADDR_W-1:0] addr  = copy_valid[part] ? {copy_slot[part], copy_index[part]} : {direct_slot, direct_chunk};

    for (genvar sub = 0; sub < FIN_SUBS; sub++) begin : g_sub
      localparam int BANK = part * FIN_SUBS + sub;

      a_buf_we: assert property (@(posedge clk) disable iff (!rst_n) buf_we[BANK] == write);
      a_buf_waddr: assert property (@(posedge clk) disable iff (!rst_n)
          write |-> buf_waddr[BANK*BUF_ADDR_W +: BUF_ADDR_W] == addr);
    end
  end

  // Nothing is accepted in reset
  emp_reset_ready_chk #(.UNIT("emp_red")) u_reset_ready (.clk(clk), .rst_n(rst_n), .ready(red_chunk_ready));

endmodule

bind emp_red emp_red_chk u_emp_red_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .deq_chunk_valid (deq_chunk_valid),
    .red_chunk_ready (red_chunk_ready),
    .deq_chunk_data  (deq_chunk_data),
    .deq_chunk_meta  (deq_chunk_meta),
    .deq_chunk_index (deq_chunk_index),
    .deq_chunk_last  (deq_chunk_last),
    .red_out_valid   (red_out_valid),
    .wr_out_ready    (wr_out_ready),
    .red_out_data    (red_out_data),
    .red_out_group   (red_out_group),
    .red_out_last    (red_out_last),
    .red_out_meta    (red_out_meta),
    .event_count     (event_count),
    .event_pop       (event_pop),
    .claim           (claim),
    .slot_open       (slot_open),
    .claim_push      (claim_push),
    .claim_room      (claim_ready_unused),
    .free_valid      (fin_free_valid),
    .free_ptr        (free_ptr),
    .slot_claimed    (slot_claimed),
    .direct_valid    (direct_valid),
    .direct_slot     (direct_slot),
    .copy_valid      (copy_valid),
    .direct_next     (direct_next),
    .part_out        (part_out),
    .copy_read       (copy_read),
    .copy_grant_slot0 (copy_grant[0]),
    .copy_grant_slot1 (copy_grant[1]),
    .older           (older),
    .acc_write       (acc_write),
    .result_addr     (result_addr),
    .bank_raddr      (bank_raddr),
    .bank_we         (bank_we),
    .bank_waddr      (bank_waddr),
    .buf_we          (buf_we),
    .buf_waddr       (buf_waddr)
);
