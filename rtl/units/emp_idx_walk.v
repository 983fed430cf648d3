// Bag walker of one queue. It takes the queue's jobs in order and turns the
// bag records and the index (and weight) entries of its current job into row
// stream items, one per cycle: ROW, ZERO, EMPTY or FAULT, and for an update
// job GRAD ahead of each bag's UPD and ZERO items, with the index entry of
// every item counted from offsets[0]. Once a job stops, normally or not, it
// drains everything still held or in flight for the job and then emits END,
// while the next job's arrays are already being read.
module emp_idx_walk #(
    parameter QUEUE = 0
) (
    clk,
    rst_n,
    wr_ptr,
    load_req,
    load_ack,
    load_valid,
    load_job,
    abort,
    rob_stop_valid,
    rob_stop_jslot,
    bag_present,
    bag_done,
    bag_head,
    bag_pop,
    ix_valid,
    ix_head,
    ix_pop,
    wt_valid,
    wt_head,
    wt_pop,
    drain_clear,
    walk_ptr,
    drain,
    item_valid,
    item_grant,
    item_meta,
    item_base,
    item_stride
);

    `include "emp_defs.vh"
    `include "emp_idx_defs.vh"

    input wire clk;
    input wire rst_n;
    input wire [JPTR_W-1:0] wr_ptr;
    output wire load_req;
    input wire load_ack;
    input wire load_valid;
    input wire [WALK_W-1:0] load_job;
    input wire abort;
    input wire rob_stop_valid;
    input wire [JSLOT_W-1:0] rob_stop_jslot;
    input wire bag_present;
    input wire bag_done;
    input wire [BAG_ENTRY_W-1:0] bag_head;
    output wire bag_pop;
    input wire ix_valid;
    input wire [IX_ENTRY_W-1:0] ix_head;
    output wire ix_pop;
    input wire wt_valid;
    input wire [WT_ENTRY_W-1:0] wt_head;
    output wire wt_pop;
    input wire drain_clear;
    output reg [JPTR_W-1:0] walk_ptr;
    output wire drain;
    output wire item_valid;
    input wire item_grant;
    output reg [RM_W-1:0] item_meta;
    output wire [ADDR_W-1:0] item_base;
    output wire [STRIDE_W-1:0] item_stride;

    localparam [FP_W-1:0] FP32_ONE = 32'h3F80_0000;
    localparam [QUEUE_W-1:0] QUEUE_ID = QUEUE;

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] W_IDLE = 3'd0;
    localparam [STATE_W-1:0] W_LOAD = 3'd1;
    localparam [STATE_W-1:0] W_RUN = 3'd2;
    localparam [STATE_W-1:0] W_FAULT = 3'd3;
    localparam [STATE_W-1:0] W_DRAIN = 3'd4;

    // Job fields
    reg  [DOMAIN_W-1:0] job_domain;
    reg  [ADDR_W-1:0]   job_base;
    reg  [STRIDE_W-1:0] job_step;
    reg  [DIM_W-1:0]    job_dim;
    reg  [FMT_W-1:0]    job_fmt;
    reg  [MODE_W-1:0]   job_mode;
    reg                 job_oob_fault;
    reg  [COUNT_W-1:0]  job_num_bags;
    reg  [SLOT_W-1:0]   job_slot;
    reg                 job_cacheable;
    reg                 job_update;
    reg                 job_state;
    reg  [ADDR_W-1:0]   job_grad;
    wire                job_wsum = (job_mode == MODE_WSUM);
    wire                job_mean = (job_mode == MODE_MEAN);
    wire [JSLOT_W-1:0]  job_jslot = {QUEUE_ID, walk_ptr[JSEQ_W-1:0]};
    wire [JSEQ_W-1:0]   seq = walk_ptr[JSEQ_W-1:0];

    // Walk state
    reg  [STATE_W-1:0]     state;
    reg  [BAG_W-1:0]       bag;
    reg  [LEN_W-1:0]       pos;
    reg  [CODE_W-1:0]      fault_code;
    reg  [DETAIL_W-1:0]    fault_detail;
    reg  [IDX_ENTRY_W-1:0] entry;
    reg                    first_bag;
    reg                    grad_sent;

    // A gradient is addressed like a row: GRAD_ADDR + bag * 4 * dim
    wire grad_next = job_update && !grad_sent;

    assign item_base = grad_next ? job_grad : job_base;
    assign item_stride = grad_next ? {{(STRIDE_W - DIM_W - 2) {1'b0}}, job_dim, 2'b00} : job_step;

    // Bag record at the head
    wire [JSEQ_W-1:0]  rec_seq = bag_head[BAG_ENTRY_W-1-:JSEQ_W];
    wire [BREC_W-1:0]  rec_kind = bag_head[LEN_W+FP_W+:BREC_W];
    wire [LEN_W-1:0]   rec_len = bag_head[FP_W+:LEN_W];
    wire [FP_W-1:0]    rec_word = bag_head[FP_W-1:0];
    wire               rec_mine = bag_present && (rec_seq == seq);
    wire               rec_ready = rec_mine && bag_done;
    wire               rec_start = (rec_kind == BREC_START);
    wire               rec_fault = (rec_kind == BREC_READ) || (rec_kind == BREC_BOUNDS);
    wire               rec_empty = (rec_len == {LEN_W{1'b0}});
    wire               bag_empty = (rec_kind == BREC_BAG) && rec_empty;
    wire               bag_rows = (rec_kind == BREC_BAG) && !rec_empty;

    // Index and weight at the heads
    wire [JSEQ_W-1:0]   ix_seq = ix_head[IX_ENTRY_W-1-:JSEQ_W];
    wire                ix_err = ix_head[VALUE_W+1];
    wire                ix_oob = ix_head[VALUE_W];
    wire [VALUE_W-1:0]  ix_data = ix_head[VALUE_W-1:0];
    wire                ix_mine = ix_valid && (ix_seq == seq);
    wire [JSEQ_W-1:0]   wt_seq = wt_head[WT_ENTRY_W-1-:JSEQ_W];
    wire                wt_err = wt_head[ADDR_W];
    wire [ADDR_W-1:0]   wt_data = wt_head[ADDR_W-1:0];
    wire                wt_mine = wt_valid && (wt_seq == seq);

    wire running = (state == W_RUN);
    wire draining = (state == W_FAULT) || (state == W_DRAIN);
    wire grad_due = running && rec_ready && bag_rows && grad_next;
    wire row_ready = running && rec_ready && bag_rows && !grad_next && ix_mine && (!job_wsum || wt_mine);
    wire oob_fault = ix_oob && job_oob_fault;
    wire row_fault = ix_err || oob_fault || (job_wsum && wt_err);
    wire pos_last = (pos == rec_len - 1'b1);
    wire bag_last = ((bag + 1'b1) == job_num_bags);
    wire held = rec_mine || ix_mine || wt_mine;

    // Update jobs emit nothing for an empty bag or the record of offsets[0]
    wire quiet = running && rec_ready && (rec_start || (bag_empty && job_update));
    wire quiet_bag_end = quiet && !rec_start;

    assign drain = draining;
    assign item_valid = (running && rec_ready && (rec_fault || (bag_empty && !job_update))) || grad_due ||
                        row_ready || (state == W_FAULT) || ((state == W_DRAIN) && drain_clear && !held);

    wire grant_end = item_grant && (state == W_DRAIN);
    wire grant_grad = item_grant && grad_due;
    wire grant_fault = item_grant && ((state == W_FAULT) || (running && rec_fault) || (row_ready && row_fault));
    wire grant_pos = item_grant && row_ready && !row_fault;
    wire grant_bag_end = item_grant && running && ((bag_empty && !job_update) || (grant_pos && pos_last));

    assign load_req = (state == W_IDLE) && (walk_ptr != wr_ptr);
    assign bag_pop = grant_bag_end || quiet || (draining && rec_ready);
    assign ix_pop = (item_grant && row_ready) || (draining && ix_mine);
    assign wt_pop = (item_grant && row_ready && job_wsum) || (draining && wt_mine);

    // Cuts. An abort adds no FAULT once the item of the job's last position
    // has been handed over, because emp_idx_out then decides at each read
    // whether it was issued, and none over a fault already found at the
    // current position, which is still emitted.
    wire stop_hit = rob_stop_valid && (rob_stop_jslot == job_jslot) &&
                    (running || draining) && !grant_end;
    wire fault_due = (running && rec_ready && rec_fault) || (row_ready && row_fault);
    wire last_handed = (grant_bag_end || quiet_bag_end) && bag_last;
    wire abort_hit = abort && running && !fault_due && !last_handed;

    // An offsets fault in bag 0 reports entry 0, because no position was applied
    wire [IDX_ENTRY_W-1:0] item_entry = (running && rec_fault && first_bag) ? {IDX_ENTRY_W{1'b0}} : entry;

    // Item meta
    always @(*) begin
        item_meta = {RM_W{1'b0}};
        item_meta[RM_JSLOT_LSB+:JSLOT_W] = job_jslot;
        item_meta[RM_DOMAIN_LSB+:DOMAIN_W] = job_domain;
        item_meta[RM_BAG_LSB+:BAG_W] = bag;
        item_meta[RM_WEIGHT_LSB+:FP_W] = FP32_ONE;
        item_meta[RM_DIM_LSB+:DIM_W] = job_dim;
        item_meta[RM_FMT_LSB+:FMT_W] = job_fmt;
        item_meta[RM_MODE_LSB+:MODE_W] = job_mode;
        item_meta[RM_NLINES_LSB+:ROW_LINES_W] = {{(ROW_LINES_W - 1) {1'b0}}, 1'b1};
        item_meta[RM_SLOT_LSB+:SLOT_W] = job_slot;
        item_meta[RM_UPD_BIT] = job_update;
        item_meta[RM_STATE_BIT] = job_update && job_state;
        if (state == W_FAULT) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
            item_meta[RM_CODE_LSB+:CODE_W] = fault_code;
            item_meta[RM_DETAIL_LSB+:DETAIL_W] = fault_detail;
        end else if (state == W_DRAIN) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_END;
        end else if (rec_kind == BREC_READ) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
            item_meta[RM_CODE_LSB+:CODE_W] = CODE_ARRAY_READ;
            item_meta[RM_DETAIL_LSB+:DETAIL_W] = {{(DETAIL_W - ADDR_W) {1'b0}}, rec_len[ADDR_W-FP_W-1:0], rec_word};
        end else if (rec_kind == BREC_BOUNDS) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
            item_meta[RM_CODE_LSB+:CODE_W] = CODE_BAD_OFFSETS;
            item_meta[RM_DETAIL_LSB+:DETAIL_W] = {{(DETAIL_W - BAG_W) {1'b0}}, bag};
        end else if (rec_empty) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_EMPTY;
            item_meta[RM_FIRST_BIT] = 1'b1;
            item_meta[RM_LAST_BIT] = 1'b1;
        end else if (grad_next) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_GRAD;
            item_meta[RM_FMT_LSB+:FMT_W] = FMT_GRAD;
            item_meta[RM_DETAIL_LSB+:DETAIL_W] = {{(DETAIL_W - BAG_W) {1'b0}}, bag};
        end else if (ix_err) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
            item_meta[RM_CODE_LSB+:CODE_W] = CODE_ARRAY_READ;
            item_meta[RM_DETAIL_LSB+:DETAIL_W] = ix_data;
        end else if (oob_fault) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
            item_meta[RM_CODE_LSB+:CODE_W] = CODE_INDEX_OOB;
            item_meta[RM_DETAIL_LSB+:DETAIL_W] = ix_data;
        end else if (job_wsum && wt_err) begin
            item_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
            item_meta[RM_CODE_LSB+:CODE_W] = CODE_ARRAY_READ;
            item_meta[RM_DETAIL_LSB+:DETAIL_W] = {{(DETAIL_W - ADDR_W) {1'b0}}, wt_data};
        end else begin
            item_meta[RM_KIND_LSB+:KIND_W] = ix_oob ? KIND_ZERO : job_update ? KIND_UPD : KIND_ROW;
            item_meta[RM_LEN_LSB+:LEN_W] = rec_len;
            item_meta[RM_PART_LSB+:2] = pos[1:0];
            item_meta[RM_FIRST_BIT] = (pos[LEN_W-1:2] == {(LEN_W - 2) {1'b0}});
            item_meta[RM_LAST_BIT] = pos_last;
            item_meta[RM_CACHE_BIT] = job_cacheable && !ix_oob && !job_update;
            if (job_wsum) begin
                item_meta[RM_WEIGHT_LSB+:FP_W] = wt_data[FP_W-1:0];
            end else if (job_mean) begin
                item_meta[RM_WEIGHT_LSB+:FP_W] = rec_word;
            end
            // The address stage multiplies the index carried here
            if (!ix_oob) begin
                item_meta[RM_DETAIL_LSB+:DETAIL_W] = ix_data;
            end
        end

        // The length field of an update item holds its index entry
        if (job_update) begin
            item_meta[RM_ENTRY_LSB+:IDX_ENTRY_W] = item_entry;
        end
    end

    // Job counts and modes
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_mode <= {MODE_W{1'b0}};
            job_oob_fault <= 1'b0;
            job_num_bags <= {COUNT_W{1'b0}};
            job_update <= 1'b0;
            job_state <= 1'b0;
        end else if (load_valid) begin
            job_mode <= load_job[WALK_MODE_LSB+:MODE_W];
            job_oob_fault <= load_job[WALK_OOB_BIT];
            job_num_bags <= load_job[WALK_BAGS_LSB+:COUNT_W];
            job_update <= load_job[WALK_UPD_BIT];
            job_state <= load_job[WALK_STATE_BIT];
        end
    end

    // Job fields for the item meta and row address
    always @(posedge clk) begin
        if (load_valid) begin
            job_domain <= load_job[WALK_DOMAIN_LSB+:DOMAIN_W];
            job_base <= load_job[WALK_BASE_LSB+:ADDR_W];
            job_step <= load_job[WALK_STRIDE_LSB+:STRIDE_W];
            job_dim <= load_job[WALK_DIM_LSB+:DIM_W];
            job_fmt <= load_job[WALK_FMT_LSB+:FMT_W];
            job_slot <= load_job[WALK_SLOT_LSB+:SLOT_W];
            job_cacheable <= load_job[WALK_CACHE_BIT];
            job_grad <= load_job[WALK_GRAD_LSB+:ADDR_W];
        end
    end

    // Index entry of the next position
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            entry <= {IDX_ENTRY_W{1'b0}};
        end else if (state == W_IDLE) begin
            entry <= {IDX_ENTRY_W{1'b0}};
        end else if (quiet && rec_start) begin
            entry <= rec_len;
        end else if (grant_pos && job_update) begin
            entry <= entry + 1'b1;
        end else if (grant_fault) begin
            entry <= item_entry;
        end
    end

    // Walk
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state <= W_IDLE;
            walk_ptr <= {JPTR_W{1'b0}};
            bag <= {BAG_W{1'b0}};
            pos <= {LEN_W{1'b0}};
            fault_code <= CODE_OK;
            fault_detail <= {DETAIL_W{1'b0}};
            first_bag <= 1'b1;
            grad_sent <= 1'b0;
        end else begin
            case (state)
                W_IDLE: begin
                    bag <= {BAG_W{1'b0}};
                    pos <= {LEN_W{1'b0}};
                    first_bag <= 1'b1;
                    grad_sent <= 1'b0;
                    if (load_ack) begin
                        state <= W_LOAD;
                    end
                end

                // A malformed job keeps its own code under an abort, as it has no read
                W_LOAD: begin
                    if (load_job[WALK_CODE_LSB+:CODE_W] != CODE_OK) begin
                        fault_code <= load_job[WALK_CODE_LSB+:CODE_W];
                        fault_detail <= load_job[WALK_DETAIL_LSB+:DETAIL_W];
                        state <= W_FAULT;
                    end else if (abort) begin
                        fault_code <= CODE_ABORTED;
                        fault_detail <= {DETAIL_W{1'b0}};
                        state <= W_FAULT;
                    end else if (load_job[WALK_BAGS_LSB+:COUNT_W] == {COUNT_W{1'b0}}) begin
                        state <= W_DRAIN;
                    end else begin
                        state <= W_RUN;
                    end
                end

                W_RUN: begin
                    if (grant_fault) begin
                        state <= W_DRAIN;
                    end else if (grant_bag_end || quiet_bag_end) begin
                        bag <= bag + 1'b1;
                        pos <= {LEN_W{1'b0}};
                        first_bag <= 1'b0;
                        grad_sent <= 1'b0;
                        if (bag_last) begin
                            state <= W_DRAIN;
                        end
                    end else if (grant_grad) begin
                        grad_sent <= 1'b1;
                    end else if (item_grant) begin
                        pos <= pos + 1'b1;
                    end
                end

                W_FAULT: begin
                    if (item_grant) begin
                        state <= W_DRAIN;
                    end
                end

                default: begin
                    if (item_grant) begin
                        walk_ptr <= walk_ptr + 1'b1;
                        state <= W_IDLE;
                    end
                end
            endcase

            // A reorder buffer stop already carries its FAULT, so only END follows
            if (stop_hit) begin
                state <= W_DRAIN;
            end else if (abort_hit) begin
                fault_code <= CODE_ABORTED;
                fault_detail <= {DETAIL_W{1'b0}};
                state <= W_FAULT;
            end
        end
    end

endmodule
