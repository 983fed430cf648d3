// Invalidation sweep of the row cache, one table slot at a time. We take a
// pending slot, compute its extent in lines from the slot registers with a
// shift-and-add multiply, and then walk the 256 sets through the lookup
// pipeline's tag read port while marking, one a cycle, every MSHR whose line
// lies in the extent. A slot invalidated again while its sweep runs stays
// pending and is swept again.
module emp_cache_sweep (
    clk,
    rst_n,
    regs_s_base,
    regs_s_rows,
    regs_s_stride,
    regs_s_dim,
    regs_s_fmt,
    regs_s_inval,
    pending,
    mark_index,
    mark_laddr,
    mark_busy,
    mark_valid,
    mark_id,
    walk_valid,
    walk_set,
    walk_take,
    walk_lo,
    walk_hi,
    inst_freeze
);

    `include "emp_defs.vh"

    input wire clk;
    input wire rst_n;

    input wire [NUM_SLOTS*ADDR_W-1:0] regs_s_base;
    input wire [NUM_SLOTS*ROWS_W-1:0] regs_s_rows;
    input wire [NUM_SLOTS*STRIDE_W-1:0] regs_s_stride;
    input wire [NUM_SLOTS*DIM_W-1:0] regs_s_dim;
    input wire [NUM_SLOTS*FMT_W-1:0] regs_s_fmt;
    input wire [NUM_SLOTS-1:0] regs_s_inval;
    output reg [NUM_SLOTS-1:0] pending;

    // MSHR marks
    output reg [MSHR_W-1:0] mark_index;
    input wire [LINE_ADDR_W-1:0] mark_laddr;
    input wire mark_busy;
    output reg mark_valid;
    output reg [MSHR_W-1:0] mark_id;

    // Set walk
    output wire walk_valid;
    output reg [SET_W-1:0] walk_set;
    input wire walk_take;
    output reg [LINE_ADDR_W-1:0] walk_lo;
    output reg [ADDR_W-1:0] walk_hi;
    output wire inst_freeze;

    localparam PROD_W = ROWS_W + STRIDE_W;
    localparam END_W = PROD_W + 2;
    localparam HI_W = END_W - LINE_OFS_W;
    localparam ROWB_W = DIM_W + 3;

    // Sweep states
    localparam ST_W = 3;
    localparam ST_IDLE = 3'd0;
    localparam ST_MUL = 3'd1;
    localparam ST_END = 3'd2;
    localparam ST_BOUNDS = 3'd3;
    localparam ST_WALK = 3'd4;
    localparam ST_DONE = 3'd5;

    // Cycles from the last MSHR read to its mark being seen by the installs
    localparam MARK_TAIL = 3;

    reg  [ST_W-1:0]      state;
    reg  [SLOT_ID_W-1:0] slot;
    reg                  again;

    reg  [ADDR_W-1:0]    base;
    reg  [ROWB_W-1:0]    row_bytes;
    reg                  empty;
    reg  [PROD_W-1:0]    mcand;
    reg  [STRIDE_W-1:0]  mplier;
    reg  [PROD_W-1:0]    product;
    reg  [END_W-1:0]     end_bytes;

    // Slot choice

    wire [NUM_SLOTS-1:0] slot_grant;
    wire                 slot_any;
    wire                 start = (state == ST_IDLE) && slot_any;

    emp_rr_arb #(
        .N(NUM_SLOTS)
    ) u_slot_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (pending),
        .advance(start),
        .grant  (slot_grant),
        .any    (slot_any)
    );

    reg [SLOT_ID_W-1:0] pick_slot;
    reg [ADDR_W-1:0]    pick_base;
    reg [ROWS_W-1:0]    pick_rows;
    reg [STRIDE_W-1:0]  pick_stride;
    reg [DIM_W-1:0]     pick_dim;
    reg [FMT_W-1:0]     pick_fmt;

    always @(*) begin : b_pick
        integer i;

        pick_slot   = {SLOT_ID_W{1'b0}};
        pick_base   = {ADDR_W{1'b0}};
        pick_rows   = {ROWS_W{1'b0}};
        pick_stride = {STRIDE_W{1'b0}};
        pick_dim    = {DIM_W{1'b0}};
        pick_fmt    = {FMT_W{1'b0}};
        for (i = 0; i < NUM_SLOTS; i = i + 1) begin
            if (slot_grant[i]) begin
                pick_slot   = pick_slot | i[SLOT_ID_W-1:0];
                pick_base   = pick_base | regs_s_base[i*ADDR_W +: ADDR_W];
                pick_rows   = pick_rows | regs_s_rows[i*ROWS_W +: ROWS_W];
                pick_stride = pick_stride | regs_s_stride[i*STRIDE_W +: STRIDE_W];
                pick_dim    = pick_dim | regs_s_dim[i*DIM_W +: DIM_W];
                pick_fmt    = pick_fmt | regs_s_fmt[i*FMT_W +: FMT_W];
            end
        end
    end

    // Bytes of one row in the slot's format
    reg [ROWB_W-1:0] pick_row_bytes;

    always @(*) begin
        case (pick_fmt)
            FMT_FP32: pick_row_bytes = {1'b0, pick_dim, 2'b00};
            FMT_INT8: pick_row_bytes = {3'b000, pick_dim} + {{(ROWB_W-4){1'b0}}, 4'd8};
            default:  pick_row_bytes = {2'b00, pick_dim, 1'b0};
        endcase
    end

    // Sequencing

    reg  [MSHR_W:0] mark_step;
    wire            marking = (state == ST_WALK) && !mark_step[MSHR_W];
    reg  [1:0]      mark_tail;
    reg             walk_end;

    // Installs wait from the first walk read until every mark is seen. An
    // install of an MSHR not yet marked could otherwise land in a set that
    // the walk has passed.
    assign inst_freeze = (state == ST_WALK) && (marking || mark_tail != 2'd0);

    wire walk_last = walk_take && (walk_set == {SET_W{1'b1}});

    assign walk_valid = (state == ST_WALK) && !walk_end;

    always @(*) begin
        mark_index = mark_step[MSHR_W-1:0];
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            state     <= ST_IDLE;
            mark_step <= {(MSHR_W+1){1'b0}};
            mark_tail <= 2'd0;
            walk_set  <= {SET_W{1'b0}};
            walk_end  <= 1'b0;
        end else begin
            case (state)
                ST_IDLE: begin
                    if (start) begin
                        state <= ST_MUL;
                    end
                end
                ST_MUL: begin
                    if (mplier == {STRIDE_W{1'b0}}) begin
                        state <= ST_END;
                    end
                end
                ST_END: begin
                    state <= ST_BOUNDS;
                end
                ST_BOUNDS: begin
                    state     <= ST_WALK;
                    mark_step <= {(MSHR_W+1){1'b0}};
                    mark_tail <= MARK_TAIL[1:0];
                    walk_set  <= {SET_W{1'b0}};
                    walk_end  <= 1'b0;
                end
                ST_WALK: begin
                    if (marking) begin
                        mark_step <= mark_step + 1'b1;
                    end else if (mark_tail != 2'd0) begin
                        mark_tail <= mark_tail - 1'b1;
                    end
                    if (walk_take) begin
                        walk_set <= walk_set + 1'b1;
                    end
                    if (walk_last) begin
                        walk_end <= 1'b1;
                    end
                    if (walk_end && !inst_freeze) begin
                        state <= ST_DONE;
                    end
                end
                default: begin
                    state <= ST_IDLE;
                end
            endcase
        end
    end

    // Extent
    // Lines [base / 64, (base + (rows - 1) * stride + row_bytes + 63) / 64).
    always @(posedge clk) begin
        if (start) begin
            base      <= pick_base;
            row_bytes <= pick_row_bytes;
            empty     <= (pick_rows == {ROWS_W{1'b0}});
            mcand     <= {{STRIDE_W{1'b0}}, pick_rows - 1'b1};
            mplier    <= pick_stride;
            product   <= {PROD_W{1'b0}};
        end else if (state == ST_MUL) begin
            product <= product + (mplier[0] ? mcand : {PROD_W{1'b0}}) +
                                 (mplier[1] ? {mcand[PROD_W-2:0], 1'b0} : {PROD_W{1'b0}});
            mcand   <= {mcand[PROD_W-3:0], 2'b00};
            mplier  <= {2'b00, mplier[STRIDE_W-1:2]};
        end
        if (state == ST_END) begin
            end_bytes <= {{(END_W-ADDR_W){1'b0}}, base} + {2'b00, product} +
                         {{(END_W-ROWB_W){1'b0}}, row_bytes} + (LINE_BYTES - 1);
        end
        if (state == ST_BOUNDS) begin
            walk_lo <= base[ADDR_W-1:LINE_OFS_W];
            walk_hi <= empty ? {{(HI_W-LINE_ADDR_W){1'b0}}, base[ADDR_W-1:LINE_OFS_W]} :
                               end_bytes[END_W-1:LINE_OFS_W];
        end
    end

    // Marks, one MSHR a cycle, compared a cycle after its line is read

    reg                   mark_check;
    reg [LINE_ADDR_W-1:0] mark_line_q;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            mark_check <= 1'b0;
            mark_valid <= 1'b0;
        end else begin
            mark_check <= marking && mark_busy;
            mark_valid <= mark_check && (mark_line_q >= walk_lo) &&
                          ({{(HI_W-LINE_ADDR_W){1'b0}}, mark_line_q} < walk_hi);
        end
    end

    reg [MSHR_W-1:0] mark_index_q;

    always @(posedge clk) begin
        mark_line_q  <= mark_laddr;
        mark_index_q <= mark_index;
        mark_id      <= mark_index_q;
    end

    // Pending bits
    // The slot under sweep is cleared at the end unless a new request came
    // in since its start.
    wire done = (state == ST_DONE);

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            slot  <= {SLOT_ID_W{1'b0}};
            again <= 1'b0;
        end else if (start) begin
            slot  <= pick_slot;
            again <= 1'b0;
        end else if (regs_s_inval[slot]) begin
            again <= 1'b1;
        end
    end

    wire [NUM_SLOTS-1:0] finished = (done && !again) ? ({{(NUM_SLOTS - 1) {1'b0}}, 1'b1} << slot) : {NUM_SLOTS{1'b0}};

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            pending <= {NUM_SLOTS{1'b0}};
        end else begin
            pending <= regs_s_inval | (pending & ~finished);
        end
    end

endmodule
