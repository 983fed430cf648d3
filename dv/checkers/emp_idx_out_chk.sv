// Bound checker for the row buffers of emp_idx_out.
module emp_idx_out_chk #(
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    clk,
    rst_n,
    s1_valid,
    s1_queue,
    s2_valid,
    s2_queue,
    push_data,
    abort,
    sched_row_pop,
    idx_row_valid,
    idx_row_meta,
    idx_row_addr,
    idx_row_split,
    count_all
);

`include "emp_defs.vh"

  localparam int ENTRY_W = RM_W + ROW_LINES_W;

  input logic                              clk;
  input logic                              rst_n;
  input logic                              s1_valid;
  input logic [QUEUE_W-1:0]                s1_queue;
  input logic                              s2_valid;
  input logic [QUEUE_W-1:0]                s2_queue;
  input logic [ENTRY_W-1:0]                push_data;
  input logic [NUM_QUEUES-1:0]             abort;
  input logic [NUM_QUEUES-1:0]             sched_row_pop;
  input logic [NUM_QUEUES-1:0]             idx_row_valid;
  input logic [NUM_QUEUES*RM_W-1:0]        idx_row_meta;
  input logic [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr;
  input logic [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
  input logic [NUM_QUEUES*CNT_W-1:0]       count_all;

  function automatic logic is_read(logic [ENTRY_W-1:0] entry);
    logic [KIND_W-1:0] kind = entry[ROW_LINES_W+RM_KIND_LSB+:KIND_W];
    return kind == KIND_ROW || kind == KIND_GRAD || kind == KIND_UPD;
  endfunction

  function automatic logic is_end(logic [ENTRY_W-1:0] entry);
    return entry[ROW_LINES_W+RM_KIND_LSB+:KIND_W] == KIND_END;
  endfunction

  // The FAULT(ABORTED) that the walker would emit at a read's position, with
  // split 1. Job, domain, bag, dim, format, mode, slot and update bits are
  // kept, and an update item's index entry.
  function automatic logic [ENTRY_W-1:0] aborted(logic [ENTRY_W-1:0] entry);
    logic [RM_W-1:0] meta = entry[ROW_LINES_W+:RM_W];
    logic [RM_W-1:0] keep = '0;
    logic [RM_W-1:0] fault = '0;
    keep[RM_JSLOT_LSB+:JSLOT_W] = '1;
    keep[RM_DOMAIN_LSB+:DOMAIN_W] = '1;
    keep[RM_BAG_LSB+:BAG_W] = '1;
    keep[RM_DIM_LSB+:DIM_W] = '1;
    keep[RM_FMT_LSB+:FMT_W] = '1;
    keep[RM_MODE_LSB+:MODE_W] = '1;
    keep[RM_SLOT_LSB+:SLOT_W] = '1;
    keep[RM_UPD_BIT] = 1'b1;
    keep[RM_STATE_BIT] = 1'b1;
    if (meta[RM_UPD_BIT]) keep[RM_ENTRY_LSB+:IDX_ENTRY_W] = '1;
    fault[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
    fault[RM_CODE_LSB+:CODE_W] = CODE_ABORTED;
    fault[RM_WEIGHT_LSB+:FP_W] = 32'h3F80_0000;
    fault[RM_NLINES_LSB+:ROW_LINES_W] = ROW_LINES_W'(1);
    return {(meta & keep) | fault, ROW_LINES_W'(1)};
  endfunction

  // Each buffer as seen at the ports, against a model of its entries. A pop
  // takes the head, and inside a cut the head leaves without a pop unless it
  // is an END. The model's stop is the abort of the cycle before.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [ENTRY_W-1:0] expected[$];
    logic               stop_seen;
    logic               cut;
    logic               left;

    wire               push = s2_valid && s2_queue == QUEUE_W'(q);
    wire               in_s1 = s1_valid && s1_queue == QUEUE_W'(q);
    wire [CNT_W-1:0]   shown = count_all[q*CNT_W+:CNT_W];
    wire [RM_W-1:0]    meta = idx_row_meta[q*RM_W+:RM_W];
    wire [ADDR_W-1:0]  addr = idx_row_addr[q*ADDR_W+:ADDR_W];
    wire [ENTRY_W-1:0] view = {meta, idx_row_split[q*ROW_LINES_W+:ROW_LINES_W]};
    wire               held = expected.size() != 0;
    wire [ENTRY_W-1:0] head = held ? expected[0] : '0;
    wire               gap = abort[q] != stop_seen;
    wire               drop = cut && held && !is_end(head);
    wire               taken = sched_row_pop[q] && held;
    wire               convert = stop_seen && is_read(head);
    wire [ENTRY_W-1:0] head_view = convert ? aborted(head) : head;
    wire [ADDR_W-1:0]  head_addr = (is_read(head) && !convert) ? head[ROW_LINES_W+RM_DETAIL_LSB+:ADDR_W] : '0;
    wire               view_read = is_read(view);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected.delete();
        stop_seen <= 1'b0;
        cut <= 1'b0;
        left <= 1'b0;
      end else begin
        left <= taken || drop;
        if (taken || drop) void'(expected.pop_front());
        if (push) expected.push_back(push_data);
        stop_seen <= abort[q];
        if (taken && convert) cut <= 1'b1;
        else if (taken && is_end(head)) cut <= 1'b0;
      end
    end

    // Count, order, no loss and no duplication. Without a stop and outside a
    // cut the head shows exactly while the buffer holds an item.
    a_count: assert property (@(posedge clk) disable iff (!rst_n) int'(shown) == expected.size());
    a_head_valid: assert property (@(posedge clk) disable iff (!rst_n)
                                   idx_row_valid[q] == (held && !gap && !drop));
    a_head_data: assert property (@(posedge clk) disable iff (!rst_n)
                                  held && !drop |-> view == head_view && addr == head_addr);

    // Stop: the gap cycle, no read shown while the stop is up, and a read
    // shown as FAULT(ABORTED) at its own bag
    a_gap: assert property (@(posedge clk) disable iff (!rst_n) gap |-> !idx_row_valid[q]);
    a_no_read: assert property (@(posedge clk) disable iff (!rst_n)
                                idx_row_valid[q] && stop_seen |-> !view_read);
    a_converted: assert property (@(posedge clk) disable iff (!rst_n)
                                  held && !drop && convert |->
                                  meta[RM_KIND_LSB+:KIND_W] == KIND_FAULT &&
                                  meta[RM_CODE_LSB+:CODE_W] == CODE_ABORTED &&
                                  meta[RM_BAG_LSB+:BAG_W] == head[ROW_LINES_W+RM_BAG_LSB+:BAG_W]);

    // An item leaves only when popped or, inside a cut, when it is not an END
    logic pop_late;

    assign pop_late = emp_idx_out.g_rowq[q].pop_late;

    a_drop_in_cut: assert property (@(posedge clk) disable iff (!rst_n) pop_late == left);

    // A pop is applied a cycle late, so the push must fit without it
    a_room: assert property (@(posedge clk) disable iff (!rst_n) int'(shown) + int'(push) <= DEPTH);

    // Room counts the items in both address stages
    a_held: assert property (@(posedge clk) disable iff (!rst_n)
                             int'(shown) + int'(in_s1) + int'(push) <= DEPTH);

    // Internal state of the buffer, as the k-induction uses it. The entries
    // behind the head must match the entries expected, in order, and the
    // stop and cut flags the model's.
    logic [CNT_W-1:0]         used;
    logic [DEPTH*ENTRY_W-1:0] entries;

    assign used    = emp_idx_out.g_rowq[q].used;
    assign entries = emp_idx_out.g_rowq[q].entries;

    a_late_pop: assert property (@(posedge clk) disable iff (!rst_n)
                                 used == shown + CNT_W'(pop_late) && int'(used) <= DEPTH);
    a_flags: assert property (@(posedge clk) disable iff (!rst_n)
                              emp_idx_out.g_rowq[q].stop_seen == stop_seen && emp_idx_out.g_rowq[q].cut == cut);

    for (genvar k = 0; k < DEPTH; k++) begin : g_entry
      a_stored: assert property (@(posedge clk) disable iff (!rst_n)
                                 k < int'(shown) |->
                                 entries[(k+int'(pop_late))*ENTRY_W+:ENTRY_W] == expected[k]);
    end
  end

endmodule

bind emp_idx_out emp_idx_out_chk #(
    .DEPTH(ROWQ_DEPTH),
    .CNT_W(ROWQ_CNT_W)
) u_idx_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s1_valid     (s1_valid),
    .s1_queue     (s1_queue),
    .s2_valid     (s2_valid),
    .s2_queue     (s2_queue),
    .push_data    (push_data),
    .abort        (abort),
    .sched_row_pop(sched_row_pop),
    .idx_row_valid(idx_row_valid),
    .idx_row_meta (idx_row_meta),
    .idx_row_addr (idx_row_addr),
    .idx_row_split(idx_row_split),
    .count_all    (count_all)
);
