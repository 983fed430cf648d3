// Bag walker of one queue. It opens the queue's current job, takes the
// offsets in order to split the index stream into bags, and turns each index
// (with its weight) into a ROW item, a ZERO marker or a FAULT. Once the job
// stops, normally or not, it waits for every array read of the job to return
// and then emits END.
module emp_idx_walk (
    clk,
    rst_n,
    load_valid,
    load_jslot,
    load_domain,
    load_code,
    load_detail,
    load_row_base,
    load_rows,
    load_stride,
    load_dim,
    load_fmt,
    load_mode,
    load_idx64,
    load_off64,
    load_oob_fault,
    load_num_bags,
    load_num_indices,
    load_index_addr,
    load_offset_addr,
    load_weight_addr,
    abort_stop,
    rob_stop_valid,
    rob_stop_jslot,
    off_valid,
    off_err,
    off_data,
    off_pop,
    ix_valid,
    ix_err,
    ix_oob,
    ix_data,
    ix_pop,
    wt_valid,
    wt_err,
    wt_data,
    wt_pop,
    drained,
    idle,
    run,
    setup_req,
    setup_ack,
    start_elem,
    job_domain,
    job_rows,
    job_stride,
    job_row_base,
    job_wsum,
    job_idx64,
    job_off64,
    job_num_bags,
    job_num_indices,
    job_index_addr,
    job_offset_addr,
    job_weight_addr,
    item_valid,
    item_grant,
    item_meta,
    job_done
);

`include "emp_defs.vh"

    localparam STREAMS = 3;
    localparam S_OFF = 0;
    localparam S_IDX = 1;
    localparam S_WGT = 2;
    localparam OFS_W = COUNT_W + 1;
    localparam [FP_W-1:0] FP32_ONE = 32'h3F80_0000;

    localparam STATE_W = 3;
    localparam [STATE_W-1:0] W_IDLE = 3'd0;
    localparam [STATE_W-1:0] W_OPEN = 3'd1;
    localparam [STATE_W-1:0] W_FIRST = 3'd2;
    localparam [STATE_W-1:0] W_BAG = 3'd3;
    localparam [STATE_W-1:0] W_EMPTY = 3'd4;
    localparam [STATE_W-1:0] W_ROWS = 3'd5;
    localparam [STATE_W-1:0] W_FAULT = 3'd6;
    localparam [STATE_W-1:0] W_END = 3'd7;

    input  wire                  clk;
    input  wire                  rst_n;
    input  wire                  load_valid;
    input  wire [JSLOT_W-1:0]    load_jslot;
    input  wire [DOMAIN_W-1:0]   load_domain;
    input  wire [CODE_W-1:0]     load_code;
    input  wire [DETAIL_W-1:0]   load_detail;
    input  wire [ADDR_W-1:0]     load_row_base;
    input  wire [ROWS_W-1:0]     load_rows;
    input  wire [STRIDE_W-1:0]   load_stride;
    input  wire [DIM_W-1:0]      load_dim;
    input  wire [FMT_W-1:0]      load_fmt;
    input  wire [MODE_W-1:0]     load_mode;
    input  wire                  load_idx64;
    input  wire                  load_off64;
    input  wire                  load_oob_fault;
    input  wire [COUNT_W-1:0]    load_num_bags;
    input  wire [COUNT_W-1:0]    load_num_indices;
    input  wire [ADDR_W-1:0]     load_index_addr;
    input  wire [ADDR_W-1:0]     load_offset_addr;
    input  wire [ADDR_W-1:0]     load_weight_addr;
    input  wire                  abort_stop;
    input  wire                  rob_stop_valid;
    input  wire [JSLOT_W-1:0]    rob_stop_jslot;
    input  wire                  off_valid;
    input  wire                  off_err;
    input  wire [ADDR_W-1:0]     off_data;
    output wire                  off_pop;
    input  wire                  ix_valid;
    input  wire                  ix_err;
    input  wire                  ix_oob;
    input  wire [DETAIL_W-1:0]   ix_data;
    output wire                  ix_pop;
    input  wire                  wt_valid;
    input  wire                  wt_err;
    input  wire [ADDR_W-1:0]     wt_data;
    output wire                  wt_pop;
    input  wire                  drained;
    output wire                  idle;
    output reg                   run;
    output reg  [STREAMS-1:0]    setup_req;
    input  wire [STREAMS-1:0]    setup_ack;
    output reg  [OFS_W-1:0]      start_elem;
    output reg  [DOMAIN_W-1:0]   job_domain;
    output reg  [ROWS_W-1:0]     job_rows;
    output reg  [STRIDE_W-1:0]   job_stride;
    output reg  [ADDR_W-1:0]     job_row_base;
    output wire                  job_wsum;
    output reg                   job_idx64;
    output reg                   job_off64;
    output reg  [COUNT_W-1:0]    job_num_bags;
    output reg  [COUNT_W-1:0]    job_num_indices;
    output reg  [ADDR_W-1:0]     job_index_addr;
    output reg  [ADDR_W-1:0]     job_offset_addr;
    output reg  [ADDR_W-1:0]     job_weight_addr;
    output wire                  item_valid;
    input  wire                  item_grant;
    output reg  [RM_W-1:0]       item_meta;
    output wire                  job_done;

    // Job fields
    reg  [JSLOT_W-1:0]  job_jslot;
    reg  [CODE_W-1:0]   job_code;
    reg  [DETAIL_W-1:0] job_detail;
    reg  [DIM_W-1:0]    job_dim;
    reg  [FMT_W-1:0]    job_fmt;
    reg  [MODE_W-1:0]   job_mode;
    reg                 job_oob_fault;

    // Walk state
    reg  [STATE_W-1:0]  state;
    reg  [BAG_W-1:0]    bag;
    reg  [LEN_W-1:0]    pos;
    reg  [LEN_W-1:0]    len;
    reg  [LEN_W-1:0]    len_m1;
    reg  [OFS_W-1:0]    lo;
    reg                 bag_last;
    reg  [CODE_W-1:0]   fault_code;
    reg  [DETAIL_W-1:0] fault_detail;
    reg                 fault_sent;

    assign job_wsum = (job_mode == MODE_WSUM);
    assign idle     = (state == W_IDLE);

    // Bag bounds
    wire [OFS_W-1:0] hi = off_data[OFS_W-1:0];
    wire [OFS_W-1:0] num_idx_ext = {1'b0, job_num_indices};
    wire             hi_bad = (lo > hi) || (hi > num_idx_ext);
    wire [LEN_W-1:0] hi_len = hi[LEN_W-1:0] - lo[LEN_W-1:0];
    wire             next_is_last = ((bag + 1'b1) == job_num_bags);

    // Item decision at the heads
    wire heads_ready = ix_valid && (!job_wsum || wt_valid);
    wire oob_fault = ix_oob && job_oob_fault;
    wire row_fault = ix_err || oob_fault || (job_wsum && wt_err);
    wire pos_last = (pos == len_m1);

    assign item_valid = (state == W_EMPTY) ||
                        ((state == W_ROWS) && heads_ready) ||
                        (state == W_FAULT) ||
                        ((state == W_END) && drained);

    wire grant_end = item_grant && (state == W_END);
    wire grant_fault = item_grant && ((state == W_FAULT) || ((state == W_ROWS) && row_fault));

    assign job_done = grant_end;
    assign off_pop  = off_valid && ((state == W_FIRST) || (state == W_BAG));
    assign ix_pop   = item_grant && (state == W_ROWS);
    assign wt_pop   = ix_pop && job_wsum;

    // Cuts
    wire stop_hit = rob_stop_valid && (rob_stop_jslot == job_jslot) &&
                    (state != W_IDLE) && !grant_end;
    wire abort_hit = abort_stop && (state != W_IDLE) && !fault_sent && !grant_end && !grant_fault;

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
        case (state)
            W_EMPTY: begin
                item_meta[RM_KIND_LSB+:KIND_W] = KIND_EMPTY;
                item_meta[RM_FIRST_BIT] = 1'b1;
                item_meta[RM_LAST_BIT] = 1'b1;
            end
            W_ROWS: begin
                if (ix_err) begin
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
                    item_meta[RM_KIND_LSB+:KIND_W] = ix_oob ? KIND_ZERO : KIND_ROW;
                    item_meta[RM_LEN_LSB+:LEN_W] = len;
                    item_meta[RM_PART_LSB+:2] = pos[1:0];
                    item_meta[RM_FIRST_BIT] = (pos[LEN_W-1:2] == {(LEN_W - 2) {1'b0}});
                    item_meta[RM_LAST_BIT] = pos_last;
                    if (job_wsum) begin
                        item_meta[RM_WEIGHT_LSB+:FP_W] = wt_data[FP_W-1:0];
                    end
                    // The address stage multiplies the index carried here
                    if (!ix_oob) begin
                        item_meta[RM_DETAIL_LSB+:DETAIL_W] = ix_data;
                    end
                end
            end
            W_FAULT: begin
                item_meta[RM_KIND_LSB+:KIND_W] = KIND_FAULT;
                item_meta[RM_CODE_LSB+:CODE_W] = fault_code;
                item_meta[RM_DETAIL_LSB+:DETAIL_W] = fault_detail;
            end
            default: begin
                item_meta[RM_KIND_LSB+:KIND_W] = KIND_END;
            end
        endcase
    end

    // Job capture
    always @(posedge clk) begin
        if ((state == W_IDLE) && load_valid) begin
            job_jslot <= load_jslot;
            job_domain <= load_domain;
            job_code <= load_code;
            job_detail <= load_detail;
            job_row_base <= load_row_base;
            job_rows <= load_rows;
            job_stride <= load_stride;
            job_dim <= load_dim;
            job_fmt <= load_fmt;
            job_mode <= load_mode;
            job_idx64 <= load_idx64;
            job_off64 <= load_off64;
            job_oob_fault <= load_oob_fault;
            job_num_bags <= load_num_bags;
            job_num_indices <= load_num_indices;
            job_index_addr <= load_index_addr;
            job_offset_addr <= load_offset_addr;
            job_weight_addr <= load_weight_addr;
        end
    end

    // Walk
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state <= W_IDLE;
            run <= 1'b0;
            setup_req <= {STREAMS{1'b0}};
            start_elem <= {OFS_W{1'b0}};
            bag <= {BAG_W{1'b0}};
            pos <= {LEN_W{1'b0}};
            len <= {LEN_W{1'b0}};
            len_m1 <= {LEN_W{1'b0}};
            lo <= {OFS_W{1'b0}};
            bag_last <= 1'b0;
            fault_code <= CODE_OK;
            fault_detail <= {DETAIL_W{1'b0}};
            fault_sent <= 1'b0;
        end else begin
            setup_req <= setup_req & ~setup_ack;

            case (state)
                W_IDLE: begin
                    if (load_valid) begin
                        state <= W_OPEN;
                        bag <= {BAG_W{1'b0}};
                        fault_sent <= 1'b0;
                        setup_req <= {STREAMS{1'b0}};
                    end
                end

                W_OPEN: begin
                    if (job_code != CODE_OK) begin
                        fault_code <= job_code;
                        fault_detail <= job_detail;
                        state <= W_FAULT;
                    end else if (job_num_bags == {COUNT_W{1'b0}}) begin
                        state <= W_END;
                    end else begin
                        run <= 1'b1;
                        setup_req[S_OFF] <= 1'b1;
                        state <= W_FIRST;
                    end
                end

                W_FIRST: begin
                    if (off_valid) begin
                        if (off_err) begin
                            fault_code <= CODE_ARRAY_READ;
                            fault_detail <= {{(DETAIL_W - ADDR_W) {1'b0}}, off_data};
                            run <= 1'b0;
                            setup_req <= {STREAMS{1'b0}};
                            state <= W_FAULT;
                        end else begin
                            lo <= hi;
                            start_elem <= hi;
                            if (hi < num_idx_ext) begin
                                setup_req[S_IDX] <= 1'b1;
                                setup_req[S_WGT] <= job_wsum;
                            end
                            state <= W_BAG;
                        end
                    end
                end

                W_BAG: begin
                    if (off_valid) begin
                        lo <= hi;
                        len <= hi_len;
                        len_m1 <= hi_len - 1'b1;
                        pos <= {LEN_W{1'b0}};
                        bag_last <= next_is_last;
                        if (off_err) begin
                            fault_code <= CODE_ARRAY_READ;
                            fault_detail <= {{(DETAIL_W - ADDR_W) {1'b0}}, off_data};
                            run <= 1'b0;
                            setup_req <= {STREAMS{1'b0}};
                            state <= W_FAULT;
                        end else if (hi_bad) begin
                            fault_code <= CODE_BAD_OFFSETS;
                            fault_detail <= {{(DETAIL_W - BAG_W) {1'b0}}, bag};
                            run <= 1'b0;
                            setup_req <= {STREAMS{1'b0}};
                            state <= W_FAULT;
                        end else if (hi == lo) begin
                            state <= W_EMPTY;
                        end else begin
                            state <= W_ROWS;
                        end
                    end
                end

                W_EMPTY: begin
                    if (item_grant) begin
                        bag <= bag + 1'b1;
                        if (bag_last) begin
                            run <= 1'b0;
                            setup_req <= {STREAMS{1'b0}};
                            state <= W_END;
                        end else begin
                            state <= W_BAG;
                        end
                    end
                end

                W_ROWS: begin
                    if (item_grant) begin
                        if (row_fault) begin
                            fault_sent <= 1'b1;
                            run <= 1'b0;
                            setup_req <= {STREAMS{1'b0}};
                            state <= W_END;
                        end else begin
                            pos <= pos + 1'b1;
                            if (pos_last) begin
                                bag <= bag + 1'b1;
                                if (bag_last) begin
                                    run <= 1'b0;
                                    setup_req <= {STREAMS{1'b0}};
                                    state <= W_END;
                                end else begin
                                    state <= W_BAG;
                                end
                            end
                        end
                    end
                end

                W_FAULT: begin
                    if (item_grant) begin
                        fault_sent <= 1'b1;
                        state <= W_END;
                    end
                end

                default: begin
                    if (item_grant) begin
                        state <= W_IDLE;
                    end
                end
            endcase

            // A reorder buffer stop already carries its FAULT, so only END follows
            if (stop_hit) begin
                fault_sent <= 1'b1;
                run <= 1'b0;
                setup_req <= {STREAMS{1'b0}};
                state <= W_END;
            end else if (abort_hit) begin
                fault_code <= CODE_ABORTED;
                fault_detail <= {DETAIL_W{1'b0}};
                run <= 1'b0;
                setup_req <= {STREAMS{1'b0}};
                state <= W_FAULT;
            end
        end
    end

endmodule
