// Bag splitter of one queue. It runs ahead of the walker through the
// offsets of the queue's jobs in order, checks each bag's bounds and writes
// one bag record per cycle into a 16-entry FIFO. A mean bag's record waits in
// the FIFO for its reciprocal from the shared core, so the walker finds it
// ready. At a job's first offset it asks for the job's index and weight
// streams, and for an update job it also pushes a record with that offset.
module emp_idx_split (
    clk,
    rst_n,
    abort,
    drain,
    walk_ptr,
    wr_ptr,
    split_ptr,
    load_req,
    load_ack,
    job_valid,
    job_seq,
    job_num_bags,
    job_num_indices,
    job_mode,
    job_bad,
    job_update,
    pend_idx,
    pend_wgt,
    pend_start,
    pend_wsum,
    idx_ack,
    wgt_ack,
    off_valid,
    off_head,
    off_pop,
    rec_req,
    rec_len,
    rec_slot,
    rec_grant,
    done_valid,
    done_slot,
    done_recip,
    bag_present,
    bag_done,
    bag_head,
    bag_pop
);

    `include "emp_defs.vh"
    `include "emp_idx_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire abort;
    input wire drain;
    input wire [JPTR_W-1:0] walk_ptr;
    input wire [JPTR_W-1:0] wr_ptr;
    output reg [JPTR_W-1:0] split_ptr;
    output wire load_req;
    input wire load_ack;
    input wire job_valid;
    input wire [JSEQ_W-1:0] job_seq;
    input wire [COUNT_W-1:0] job_num_bags;
    input wire [COUNT_W-1:0] job_num_indices;
    input wire [MODE_W-1:0] job_mode;
    input wire job_bad;
    input wire job_update;
    output reg pend_idx;
    output reg pend_wgt;
    output reg [OFS_W-1:0] pend_start;
    output wire pend_wsum;
    input wire idx_ack;
    input wire wgt_ack;
    input wire off_valid;
    input wire [OFF_ENTRY_W-1:0] off_head;
    output wire off_pop;
    output wire rec_req;
    output wire [LEN_W-1:0] rec_len;
    output wire [BAG_PTR_W-1:0] rec_slot;
    input wire rec_grant;
    input wire done_valid;
    input wire [BAG_PTR_W-1:0] done_slot;
    input wire [FP_W-1:0] done_recip;
    output wire bag_present;
    output wire bag_done;
    output wire [BAG_ENTRY_W-1:0] bag_head;
    input wire bag_pop;

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] SP_IDLE = 3'd0;
    localparam [STATE_W-1:0] SP_LOAD = 3'd1;
    localparam [STATE_W-1:0] SP_FIRST = 3'd2;
    localparam [STATE_W-1:0] SP_BAGS = 3'd3;
    localparam [STATE_W-1:0] SP_DONE = 3'd4;
    localparam FILL_W = BAG_PTR_W + 1;

    reg  [STATE_W-1:0]  state;
    reg  [COUNT_W-1:0]  num_bags;
    reg  [COUNT_W-1:0]  num_indices;
    reg                 mean;
    reg                 wsum;
    reg                 update;
    reg  [COUNT_W-1:0]  bag;
    reg  [OFS_W-1:0]    lo;

    // Bag record FIFO
    reg  [BAG_DEPTH*BAG_ENTRY_W-1:0] entries;
    reg  [BAG_DEPTH-1:0]             done;
    reg  [FILL_W-1:0]                wr;
    reg  [FILL_W-1:0]                rd;

    wire [JSEQ_W-1:0] seq = split_ptr[JSEQ_W-1:0];
    wire              room = ((wr - rd) != BAG_DEPTH[FILL_W-1:0]);
    wire              abandon = drain && (split_ptr == walk_ptr);

    // Offset head
    wire [JSEQ_W-1:0] off_seq = off_head[OFF_ENTRY_W-1-:JSEQ_W];
    wire              off_err = off_head[ADDR_W];
    wire [ADDR_W-1:0] off_data = off_head[ADDR_W-1:0];
    wire [OFS_W-1:0]  hi = off_data[OFS_W-1:0];
    wire              walking = (state == SP_FIRST) || (state == SP_BAGS);
    wire              mine = off_valid && (off_seq == seq) && walking && !abandon && !abort;
    wire              stale = off_valid && ((walking && (off_seq != seq)) ||
                                            (drain && (off_seq == walk_ptr[JSEQ_W-1:0])));

    // Bag bounds
    wire              bounds_bad = (lo > hi) || (hi > {1'b0, num_indices});
    wire [LEN_W-1:0]  len = hi[LEN_W-1:0] - lo[LEN_W-1:0];
    wire              rec_fault = off_err || bounds_bad;
    wire              need_recip = mean && !rec_fault && (len != {LEN_W{1'b0}});

    wire first_take = mine && room && (state == SP_FIRST);
    wire bag_try = mine && room && (state == SP_BAGS);
    wire bag_take = bag_try && (!need_recip || rec_grant);
    wire push = (first_take && (off_err || update)) || bag_take;

    assign rec_req = bag_try && need_recip;
    assign rec_len = len;
    assign rec_slot = wr[BAG_PTR_W-1:0];
    assign off_pop = first_take || bag_take || stale;
    assign load_req = (state == SP_IDLE) && (split_ptr != wr_ptr) && !abort && !abandon;
    assign pend_wsum = wsum;

    // Record written on push
    reg [BREC_W-1:0] push_kind;
    reg [LEN_W-1:0]  push_len;
    reg [FP_W-1:0]   push_word;
    always @(*) begin
        push_kind = BREC_BAG;
        push_len = len;
        push_word = {FP_W{1'b0}};
        if (off_err) begin
            push_kind = BREC_READ;
            {push_len, push_word} = {{(LEN_W + FP_W - ADDR_W) {1'b0}}, off_data};
        end else if (state == SP_FIRST) begin
            push_kind = BREC_START;
            push_len = hi[LEN_W-1:0];
        end else if (bounds_bad) begin
            push_kind = BREC_BOUNDS;
        end
    end

    // Head
    wire [BAG_PTR_W-1:0] head_at = rd[BAG_PTR_W-1:0];
    wire [BAG_PTR_W-1:0] tail_at = wr[BAG_PTR_W-1:0];
    reg  [BAG_ENTRY_W-1:0] head_entry;
    integer e;
    always @(*) begin
        head_entry = {BAG_ENTRY_W{1'b0}};
        for (e = 0; e < BAG_DEPTH; e = e + 1) begin
            head_entry = head_entry | ({BAG_ENTRY_W{head_at == e[BAG_PTR_W-1:0]}} & entries[e*BAG_ENTRY_W+:BAG_ENTRY_W]);
        end
    end

    assign bag_present = (wr != rd);
    assign bag_done = done[head_at];
    assign bag_head = head_entry;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr <= {FILL_W{1'b0}};
            rd <= {FILL_W{1'b0}};
        end else begin
            if (push) begin
                wr <= wr + 1'b1;
            end
            if (bag_pop) begin
                rd <= rd + 1'b1;
            end
        end
    end

    // Bag records, one decoded write per slot. A returning reciprocal takes
    // priority over a push to the same slot. Entries are not reset.
    genvar ge;
    generate
        for (ge = 0; ge < BAG_DEPTH; ge = ge + 1) begin : g_entry
            localparam [BAG_PTR_W-1:0] SLOT_ID = ge;
            wire push_here = push && (tail_at == SLOT_ID);
            wire done_here = done_valid && (done_slot == SLOT_ID);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    done[ge] <= 1'b0;
                end else if (done_here) begin
                    done[ge] <= 1'b1;
                end else if (push_here) begin
                    done[ge] <= !need_recip || first_take;
                end
            end

            always @(posedge clk) begin
                if (push_here) begin
                    entries[ge*BAG_ENTRY_W+:BAG_ENTRY_W] <= {seq, push_kind, push_len, push_word};
                end
                if (done_here) begin
                    entries[ge*BAG_ENTRY_W+:FP_W] <= done_recip;
                end
            end
        end
    endgenerate

    // Job walk
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state <= SP_IDLE;
            split_ptr <= {JPTR_W{1'b0}};
            num_bags <= {COUNT_W{1'b0}};
            num_indices <= {COUNT_W{1'b0}};
            mean <= 1'b0;
            wsum <= 1'b0;
            update <= 1'b0;
            bag <= {COUNT_W{1'b0}};
            lo <= {OFS_W{1'b0}};
            pend_idx <= 1'b0;
            pend_wgt <= 1'b0;
            pend_start <= {OFS_W{1'b0}};
        end else if (abandon) begin
            state <= SP_IDLE;
            split_ptr <= split_ptr + 1'b1;
            pend_idx <= 1'b0;
            pend_wgt <= 1'b0;
        end else begin
            if (idx_ack) begin
                pend_idx <= 1'b0;
            end
            if (wgt_ack) begin
                pend_wgt <= 1'b0;
            end

            case (state)
                SP_IDLE: begin
                    if (load_ack) begin
                        state <= SP_LOAD;
                    end
                end

                SP_LOAD: begin
                    if (job_valid && (job_seq == seq)) begin
                        num_bags <= job_num_bags;
                        num_indices <= job_num_indices;
                        mean <= (job_mode == MODE_MEAN);
                        wsum <= (job_mode == MODE_WSUM);
                        update <= job_update;
                        if (job_bad) begin
                            split_ptr <= split_ptr + 1'b1;
                            state <= SP_IDLE;
                        end else begin
                            state <= SP_FIRST;
                        end
                    end
                end

                SP_FIRST: begin
                    if (first_take) begin
                        lo <= hi;
                        bag <= {COUNT_W{1'b0}};
                        if (!off_err && (hi < {1'b0, num_indices})) begin
                            pend_idx <= 1'b1;
                            pend_wgt <= wsum;
                            pend_start <= hi;
                        end
                        if (off_err || (num_bags == {COUNT_W{1'b0}})) begin
                            state <= SP_DONE;
                        end else begin
                            state <= SP_BAGS;
                        end
                    end
                end

                SP_BAGS: begin
                    if (bag_take) begin
                        lo <= hi;
                        bag <= bag + 1'b1;
                        if (rec_fault || ((bag + 1'b1) == num_bags)) begin
                            state <= SP_DONE;
                        end
                    end
                end

                default: begin
                    if (!pend_idx && !pend_wgt) begin
                        split_ptr <= split_ptr + 1'b1;
                        state <= SP_IDLE;
                    end
                end
            endcase
        end
    end

endmodule
