// Invalidation sweep of the row cache. We take the extent that emp_regs
// offers for one table slot, in lines, and walk the 256 sets through the
// lookup pipeline's tag read port while marking, one a cycle, every MSHR whose
// line lies in the extent. The done pulse tells emp_regs the walk is over.
module emp_cache_sweep (
    clk,
    rst_n,
    regs_inval_valid,
    cache_inval_ready,
    regs_inval_slot,
    regs_inval_first,
    regs_inval_last,
    cache_inval_done,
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

    // Offer from emp_regs
    input wire regs_inval_valid;
    output wire cache_inval_ready;
    input wire [SLOT_ID_W-1:0] regs_inval_slot;
    input wire [LINE_ADDR_W-1:0] regs_inval_first;
    input wire [LINE_ADDR_W-1:0] regs_inval_last;
    output wire cache_inval_done;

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

    localparam HI_W = ADDR_W;

    // Sweep states, numbered as the bound checker and proof expect
    localparam ST_W = 3;
    localparam ST_IDLE = 3'd0;
    localparam ST_BOUNDS = 3'd3;
    localparam ST_WALK = 3'd4;
    localparam ST_DONE = 3'd5;

    // Cycles from the last MSHR read to its mark being seen by the installs
    localparam MARK_TAIL = 3;

    reg [ST_W-1:0]      state;
    reg [SLOT_ID_W-1:0] slot;

    assign cache_inval_ready = state == ST_IDLE;
    assign cache_inval_done  = state == ST_DONE;

    wire take = regs_inval_valid && cache_inval_ready;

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
                    if (take) begin
                        state <= ST_BOUNDS;
                    end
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
    // Lines [first, last + 1), with the offer's slot kept for the checker
    always @(posedge clk) begin
        if (take) begin
            slot    <= regs_inval_slot;
            walk_lo <= regs_inval_first;
            walk_hi <= {{(ADDR_W - LINE_ADDR_W) {1'b0}}, regs_inval_last} + 1'b1;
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

endmodule
