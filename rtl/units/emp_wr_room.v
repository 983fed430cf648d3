// Output room of the writer. Per queue we count the bag bursts that may still
// need a free entry of the outstanding table: the bound of every bag that
// emp_rob has released and the packer has not finished, plus every closed bag
// burst that has no B response yet. A domain keeps its room bit while each of
// its queues has space below the bag limit for three more bags of the largest
// bound: two for the pulses the registered bit cannot see yet, and one for the
// bag in the packer, whose closed bursts count on top of its bound.
module emp_wr_room #(
    parameter TABLE_DEPTH = 20
) (
    clk,
    rst_n,
    cap_valid,
    cap_jslot,
    cap_dim,
    cap_bf16,
    rob_bag_valid,
    rob_bag_domain,
    rob_bag_jslot,
    pack_burst,
    pack_bag_end,
    pack_fault,
    pack_end,
    pack_jslot,
    rsp_bag,
    rsp_queue,
    wr_d_room
);

    `include "emp_defs.vh"

    localparam LOAD_W = 6;
    localparam BAGS_W = 5;
    localparam BOUND_W = 2;
    localparam BYTES_W = DIM_W + 3;
    localparam LINES_W = BYTES_W - LINE_OFS_W;
    localparam MAX_BOUND = 3;
    localparam ROOM_BAGS = 3;
    localparam LOAD_LIMIT = TABLE_DEPTH - JOBS_PER_QUEUE;
    localparam LATE_START = LINE_BYTES - OUT_ALIGN_BYTES;
    localparam [LOAD_W-1:0] ROOM_LOAD = LOAD_LIMIT - ROOM_BAGS * MAX_BOUND;

    input wire clk;
    input wire rst_n;

    // Job capture
    input wire cap_valid;
    input wire [JSLOT_W-1:0] cap_jslot;
    input wire [DIM_W-1:0] cap_dim;
    input wire cap_bf16;

    // Bag starts released by emp_rob
    input wire rob_bag_valid;
    input wire [DOMAIN_W-1:0] rob_bag_domain;
    input wire [JSLOT_W-1:0] rob_bag_jslot;

    // Packer events
    input wire pack_burst;
    input wire pack_bag_end;
    input wire pack_fault;
    input wire pack_end;
    input wire [JSLOT_W-1:0] pack_jslot;

    // Bag burst answered
    input wire rsp_bag;
    input wire [QUEUE_W-1:0] rsp_queue;

    output reg [NUM_DOMAINS-1:0] wr_d_room;

    // Bag bound of each job slot. A bag starting 48 bytes into a line finishes
    // the most lines, (bytes + 48) / 64. A run of n lines splits at 16 beats
    // and at most once at a 4 KB boundary, so it needs at most
    // 1 + ceil((n - 1) / 16) bursts: 1 for 16 bytes, 3 for FP32 at dim 280.
    wire [BYTES_W-1:0] cap_bytes = cap_bf16 ? {2'b00, cap_dim, 1'b0} : {1'b0, cap_dim, 2'b00};
    wire [BYTES_W-1:0] cap_reach = cap_bytes + LATE_START;
    wire [LINES_W-1:0] cap_lines = cap_reach[BYTES_W-1:LINE_OFS_W];
    wire [LINES_W-1:0] cap_extra = cap_lines + {{(LINES_W - 4) {1'b0}}, 4'd14};
    wire [BOUND_W-1:0] cap_bound = {{(BOUND_W - 1) {1'b0}}, 1'b1} + cap_extra[BOUND_W+3:4];

    // A legal dimension finishes at most 32 lines
    wire unused_reach = &{1'b0, cap_reach[LINE_OFS_W-1:0], cap_extra[LINES_W-1:BOUND_W+4], cap_extra[3:0]};

    reg  [BOUND_W-1:0] slot_bound [0:NUM_JSLOTS-1];
    reg  [NUM_JSLOTS-1:0] slot_odd;

    // Bags of a slot pass the packer in release order, and a FAULT or END
    // follows at most one released bag that it cuts. So when either arrives, a
    // cut bag is still charged exactly when the slot has seen an odd number of
    // releases and finished bags.
    wire [QUEUE_W-1:0] bag_queue  = rob_bag_jslot[JSLOT_W-1-:QUEUE_W];
    wire [QUEUE_W-1:0] pack_queue = pack_jslot[JSLOT_W-1-:QUEUE_W];
    wire [BOUND_W-1:0] bag_bound  = slot_bound[rob_bag_jslot];
    wire [BOUND_W-1:0] pack_bound = slot_bound[pack_jslot];

    reg  [BAGS_W-1:0]  queue_bags [0:NUM_QUEUES-1];
    reg  [LOAD_W-1:0]  queue_load [0:NUM_QUEUES-1];
    reg  [DOMAIN_W-1:0] queue_domain [0:NUM_QUEUES-1];
    wire [NUM_QUEUES-1:0] queue_fits;

    // A finished bag of a queue with nothing charged was never released
    // through the room handshake, and we leave the counts alone.
    wire bag_open  = (queue_bags[pack_queue] != {BAGS_W{1'b0}});
    wire bag_close = (pack_bag_end && bag_open) || ((pack_fault || pack_end) && slot_odd[pack_jslot]);

    genvar s;
    generate
        for (s = 0; s < NUM_JSLOTS; s = s + 1) begin : g_slot
            wire [JSLOT_W-1:0] slot_id = s;
            wire               toggle  = (rob_bag_valid && (rob_bag_jslot == slot_id)) ^
                                         (bag_close && (pack_jslot == slot_id));

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    slot_bound[s] <= {BOUND_W{1'b0}};
                    slot_odd[s]   <= 1'b0;
                end else if (cap_valid && (cap_jslot == slot_id)) begin
                    slot_bound[s] <= cap_bound;
                    slot_odd[s]   <= 1'b0;
                end else if (toggle) begin
                    slot_odd[s] <= !slot_odd[s];
                end
            end
        end
    endgenerate

    // Queue counts
    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            wire [QUEUE_W-1:0] queue_id = q;
            wire               charge   = rob_bag_valid && (bag_queue == queue_id);
            wire               refund   = bag_close && (pack_queue == queue_id);
            wire               closed   = pack_burst && (pack_queue == queue_id);
            wire               answered = rsp_bag && (rsp_queue == queue_id);
            wire [LOAD_W-1:0]  load_up  = (charge ? {{(LOAD_W - BOUND_W) {1'b0}}, bag_bound} : {LOAD_W{1'b0}}) +
                                          {{(LOAD_W - 1) {1'b0}}, closed};
            wire [LOAD_W-1:0]  load_down = (refund ? {{(LOAD_W - BOUND_W) {1'b0}}, pack_bound} : {LOAD_W{1'b0}}) +
                                           {{(LOAD_W - 1) {1'b0}}, answered};

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    queue_bags[q]   <= {BAGS_W{1'b0}};
                    queue_load[q]   <= {LOAD_W{1'b0}};
                    queue_domain[q] <= {DOMAIN_W{1'b0}};
                end else begin
                    queue_bags[q] <= queue_bags[q] + {{(BAGS_W - 1) {1'b0}}, charge} -
                                     {{(BAGS_W - 1) {1'b0}}, refund};
                    queue_load[q] <= queue_load[q] + load_up - load_down;
                    if (charge) begin
                        queue_domain[q] <= rob_bag_domain;
                    end
                end
            end

            assign queue_fits[q] = (queue_load[q] <= ROOM_LOAD);
        end
    endgenerate

    // Room per domain
    reg [NUM_DOMAINS-1:0] room_next;
    integer               domain;
    integer               queue;

    always @(*) begin
        for (domain = 0; domain < NUM_DOMAINS; domain = domain + 1) begin
            room_next[domain] = 1'b1;
            for (queue = 0; queue < NUM_QUEUES; queue = queue + 1) begin
                if ((queue_domain[queue] == domain[DOMAIN_W-1:0]) && !queue_fits[queue]) begin
                    room_next[domain] = 1'b0;
                end
            end
        end
    end

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            wr_d_room <= {NUM_DOMAINS{1'b0}};
        end else begin
            wr_d_room <= room_next;
        end
    end

endmodule
