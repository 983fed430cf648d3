// Job slot table and completion records of the writer. Each slot counts its
// closed bag and row bursts that still wait for a response, and keeps its
// fault or write error in a status RAM. A queue's oldest live job is written
// out once its END has passed and its count is zero, one queue per cycle in
// round robin, and the record's own B response raises wr_cpl_valid. An update
// job's record carries its stop point and the WERR flag.
module emp_wr_jobs (
    clk,
    rst_n,
    cap_valid,
    cap_jslot,
    cap_num_bags,
    cap_cookie,
    cap_cpl_addr,
    cap_phase,
    cap_update,
    burst_push,
    burst_jslot,
    end_push,
    end_jslot,
    fault_push,
    fault_ready,
    fault_jslot,
    fault_code,
    fault_detail,
    fault_bag,
    row_push,
    row_jslot,
    row_end_push,
    row_end_jslot,
    row_end_entry,
    row_fault_push,
    row_fault_ready,
    row_fault_jslot,
    row_fault_code,
    row_fault_detail,
    row_fault_entry,
    rsp_valid,
    rsp_jslot,
    rsp_cpl,
    rsp_err,
    rsp_addr,
    cpl_valid,
    cpl_ready,
    cpl_jslot,
    cpl_addr,
    cpl_data,
    wr_cpl_valid,
    wr_cpl_jslot,
    wr_cpl_code,
    wr_cpl_cookie,
    wr_cpl_detail
);

    `include "emp_defs.vh"

    localparam QUARTER_BITS = 8 * OUT_ALIGN_BYTES;
    localparam JOB_CNT_W = 6;
    localparam PARAM_W = COUNT_W + 1 + ADDR_W + COOKIE_W;
    localparam STATUS_W = BAG_W + DETAIL_W + CODE_W;
    localparam FINAL_W = ADDR_W + COOKIE_W + DETAIL_W + CODE_W;
    localparam CPL_STATUS_W = 32;
    localparam CPL_BAG_W = 32;

    input wire clk;
    input wire rst_n;

    // Job capture
    input wire cap_valid;
    input wire [JSLOT_W-1:0] cap_jslot;
    input wire [COUNT_W-1:0] cap_num_bags;
    input wire [COOKIE_W-1:0] cap_cookie;
    input wire [ADDR_W-1:0] cap_cpl_addr;
    input wire cap_phase;
    input wire cap_update;

    // Packer events
    input wire burst_push;
    input wire [JSLOT_W-1:0] burst_jslot;
    input wire end_push;
    input wire [JSLOT_W-1:0] end_jslot;
    input wire fault_push;
    output wire fault_ready;
    input wire [JSLOT_W-1:0] fault_jslot;
    input wire [CODE_W-1:0] fault_code;
    input wire [DETAIL_W-1:0] fault_detail;
    input wire [BAG_W-1:0] fault_bag;

    // Row packer events. A FAULT's entry takes the place of its bag.
    input wire row_push;
    input wire [JSLOT_W-1:0] row_jslot;
    input wire row_end_push;
    input wire [JSLOT_W-1:0] row_end_jslot;
    input wire [IDX_ENTRY_W-1:0] row_end_entry;
    input wire row_fault_push;
    output wire row_fault_ready;
    input wire [JSLOT_W-1:0] row_fault_jslot;
    input wire [CODE_W-1:0] row_fault_code;
    input wire [DETAIL_W-1:0] row_fault_detail;
    input wire [BAG_W-1:0] row_fault_entry;

    // Write responses
    input wire rsp_valid;
    input wire [JSLOT_W-1:0] rsp_jslot;
    input wire rsp_cpl;
    input wire rsp_err;
    input wire [ADDR_W-1:0] rsp_addr;

    // Completion record to issue
    output wire cpl_valid;
    input wire cpl_ready;
    output wire [JSLOT_W-1:0] cpl_jslot;
    output wire [ADDR_W-1:0] cpl_addr;
    output wire [QUARTER_BITS-1:0] cpl_data;

    // Completion reported
    output reg wr_cpl_valid;
    output reg [JSLOT_W-1:0] wr_cpl_jslot;
    output reg [CODE_W-1:0] wr_cpl_code;
    output reg [COOKIE_W-1:0] wr_cpl_cookie;
    output reg [DETAIL_W-1:0] wr_cpl_detail;

    integer                        head_queue;
    reg  [JSLOT_W-1:0]             head_slot;
    integer                        grant_index;

    // Slot state
    reg  [NUM_JSLOTS-1:0]          job_live;
    reg  [NUM_JSLOTS-1:0]          job_ended;
    reg  [NUM_JSLOTS-1:0]          job_fault;
    reg  [NUM_JSLOTS-1:0]          job_werr;
    reg  [NUM_JSLOTS-1:0]          job_update;
    reg  [JOB_CNT_W-1:0]           job_count [0:NUM_JSLOTS-1];
    reg  [JSEQ_W-1:0]              queue_head [0:NUM_QUEUES-1];

    // Status writes, a write error response goes first and a FAULT waits. A
    // row FAULT also waits for a bag FAULT in the same cycle.
    wire data_rsp   = rsp_valid && !rsp_cpl;
    wire werr_write = data_rsp && rsp_err && !job_fault[rsp_jslot] && !job_werr[rsp_jslot];

    assign fault_ready     = !rsp_valid;
    assign row_fault_ready = !rsp_valid && !fault_push;

    wire                 status_we    = werr_write || fault_push || row_fault_push;
    wire [JSLOT_W-1:0]   status_waddr = werr_write ? rsp_jslot : fault_push ? fault_jslot : row_fault_jslot;
    wire [STATUS_W-1:0]  status_wdata = werr_write ? {{BAG_W{1'b0}}, {(DETAIL_W - ADDR_W) {1'b0}}, rsp_addr, CODE_WRITE_ERR} :
                                        fault_push ? {fault_bag, fault_detail, fault_code} :
                                                     {row_fault_entry, row_fault_detail, row_fault_code};

    // Pick a queue whose head job is done
    reg  [NUM_QUEUES-1:0]          queue_done;
    wire [NUM_QUEUES-1:0]          queue_grant;
    wire                           queue_any;
    reg  [QUEUE_W-1:0]             grant_queue;

    always @(*) begin
        for (head_queue = 0; head_queue < NUM_QUEUES; head_queue = head_queue + 1) begin
            head_slot              = {head_queue[QUEUE_W-1:0], queue_head[head_queue]};
            queue_done[head_queue] = job_live[head_slot] && job_ended[head_slot] &&
                                     (job_count[head_slot] == {JOB_CNT_W{1'b0}});
        end
    end

    always @(*) begin
        grant_queue = {QUEUE_W{1'b0}};
        for (grant_index = 0; grant_index < NUM_QUEUES; grant_index = grant_index + 1) begin
            if (queue_grant[grant_index]) begin
                grant_queue = grant_queue | grant_index[QUEUE_W-1:0];
            end
        end
    end

    reg                            valid_c1;
    reg  [JSLOT_W-1:0]             jslot_c1;
    reg                            status_c1;
    reg                            fault_c1;
    reg                            update_c1;
    reg                            werr_c1;

    wire fire_c0 = queue_any && (!valid_c1 || cpl_ready);
    wire [JSLOT_W-1:0] jslot_c0 = {grant_queue, queue_head[grant_queue]};

    emp_rr_arb #(
        .N(NUM_QUEUES)
    ) u_queue_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (queue_done),
        .advance(fire_c0),
        .grant  (queue_grant),
        .any    (queue_any)
    );

    // Job parameters and status
    wire [PARAM_W-1:0]  param_rdata;
    wire [STATUS_W-1:0] status_rdata;

    emp_ram_1r1w #(
        .WIDTH (PARAM_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_param_ram (
        .clk  (clk),
        .re   (fire_c0),
        .raddr(jslot_c0),
        .rdata(param_rdata),
        .we   (cap_valid),
        .waddr(cap_jslot),
        .wdata({cap_num_bags, cap_phase, cap_cpl_addr, cap_cookie})
    );

    emp_ram_1r1w #(
        .WIDTH (STATUS_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_status_ram (
        .clk  (clk),
        .re   (fire_c0),
        .raddr(jslot_c0),
        .rdata(status_rdata),
        .we   (status_we),
        .waddr(status_waddr),
        .wdata(status_wdata)
    );

    // Stop point of an update job that ended without a fault
    wire [IDX_ENTRY_W-1:0] end_entry_rdata;

    emp_ram_1r1w #(
        .WIDTH (IDX_ENTRY_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_entry_ram (
        .clk  (clk),
        .re   (fire_c0),
        .raddr(jslot_c0),
        .rdata(end_entry_rdata),
        .we   (row_end_push),
        .waddr(row_end_jslot),
        .wdata(row_end_entry)
    );

    // Record contents
    wire [COOKIE_W-1:0] cookie_c1   = param_rdata[COOKIE_W-1:0];
    wire [ADDR_W-1:0]   cpl_addr_c1 = param_rdata[COOKIE_W+:ADDR_W];
    wire                phase_c1    = param_rdata[COOKIE_W+ADDR_W];
    wire [COUNT_W-1:0]  num_bags_c1 = param_rdata[PARAM_W-1-:COUNT_W];
    wire [CODE_W-1:0]   code_c1     = status_c1 ? status_rdata[CODE_W-1:0] : CODE_OK;
    wire [DETAIL_W-1:0] detail_c1   = status_c1 ? status_rdata[CODE_W+:DETAIL_W] : {DETAIL_W{1'b0}};
    wire [BAG_W-1:0]    bag_c1      = fault_c1 ? status_rdata[STATUS_W-1-:BAG_W] :
                                      update_c1 ? end_entry_rdata : num_bags_c1;
    wire                werr_bit_c1 = update_c1 && werr_c1;

    assign cpl_valid = valid_c1;
    assign cpl_jslot = jslot_c1;
    assign cpl_addr  = cpl_addr_c1;
    assign cpl_data  = {{(CPL_BAG_W - BAG_W) {1'b0}}, bag_c1,
                        phase_c1, {(CPL_STATUS_W - 2 - CODE_W) {1'b0}}, werr_bit_c1, code_c1,
                        cookie_c1};

    // What the record's response reports
    wire [FINAL_W-1:0] final_rdata;
    reg                valid_r2;
    reg  [JSLOT_W-1:0] jslot_r2;
    reg                err_r2;

    emp_ram_1r1w #(
        .WIDTH (FINAL_W),
        .DEPTH (NUM_JSLOTS),
        .ADDR_W(JSLOT_W)
    ) u_final_ram (
        .clk  (clk),
        .re   (rsp_valid && rsp_cpl),
        .raddr(rsp_jslot),
        .rdata(final_rdata),
        .we   (valid_c1 && cpl_ready),
        .waddr(jslot_c1),
        .wdata({cpl_addr_c1, cookie_c1, detail_c1, code_c1})
    );

    wire [CODE_W-1:0]   final_code     = final_rdata[CODE_W-1:0];
    wire [DETAIL_W-1:0] final_detail   = final_rdata[CODE_W+:DETAIL_W];
    wire [COOKIE_W-1:0] final_cookie   = final_rdata[CODE_W+DETAIL_W+:COOKIE_W];
    wire [ADDR_W-1:0]   final_cpl_addr = final_rdata[FINAL_W-1-:ADDR_W];

    // Queue head follows the first job captured into an idle queue
    wire [QUEUE_W-1:0]        cap_queue  = cap_jslot[JSLOT_W-1-:QUEUE_W];
    wire [NUM_JSLOTS-1:0]     live_clear = fire_c0 ? ({{(NUM_JSLOTS - 1) {1'b0}}, 1'b1} << jslot_c0) :
                                                     {NUM_JSLOTS{1'b0}};
    wire [NUM_JSLOTS-1:0]     live_kept  = job_live & ~live_clear;
    wire [JOBS_PER_QUEUE-1:0] cap_others = live_kept[cap_queue*JOBS_PER_QUEUE+:JOBS_PER_QUEUE];

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            job_live      <= {NUM_JSLOTS{1'b0}};
            job_ended     <= {NUM_JSLOTS{1'b0}};
            job_fault     <= {NUM_JSLOTS{1'b0}};
            job_werr      <= {NUM_JSLOTS{1'b0}};
            job_update    <= {NUM_JSLOTS{1'b0}};
            valid_c1      <= 1'b0;
            status_c1     <= 1'b0;
            fault_c1      <= 1'b0;
            update_c1     <= 1'b0;
            werr_c1       <= 1'b0;
            jslot_c1      <= {JSLOT_W{1'b0}};
            valid_r2      <= 1'b0;
            err_r2        <= 1'b0;
            jslot_r2      <= {JSLOT_W{1'b0}};
            wr_cpl_valid  <= 1'b0;
            wr_cpl_jslot  <= {JSLOT_W{1'b0}};
            wr_cpl_code   <= {CODE_W{1'b0}};
            wr_cpl_cookie <= {COOKIE_W{1'b0}};
            wr_cpl_detail <= {DETAIL_W{1'b0}};
        end else begin
            // Flags
            if (end_push) begin
                job_ended[end_jslot] <= 1'b1;
            end
            if (row_end_push) begin
                job_ended[row_end_jslot] <= 1'b1;
            end
            if (fault_push) begin
                job_fault[fault_jslot] <= 1'b1;
            end
            if (row_fault_push) begin
                job_fault[row_fault_jslot] <= 1'b1;
            end
            // Every error counts for WERR, also one after a fault
            if (data_rsp && rsp_err) begin
                job_werr[rsp_jslot] <= 1'b1;
            end
            job_live <= live_kept;

            // Completion pick
            if (fire_c0) begin
                jslot_c1  <= jslot_c0;
                status_c1 <= job_fault[jslot_c0] || job_werr[jslot_c0];
                fault_c1  <= job_fault[jslot_c0];
                update_c1 <= job_update[jslot_c0];
                werr_c1   <= job_werr[jslot_c0];
            end
            if (fire_c0) begin
                valid_c1 <= 1'b1;
            end else if (cpl_ready) begin
                valid_c1 <= 1'b0;
            end

            // Capture, after the pick so it wins
            if (cap_valid) begin
                job_live[cap_jslot]  <= 1'b1;
                job_ended[cap_jslot] <= 1'b0;
                job_fault[cap_jslot] <= 1'b0;
                job_werr[cap_jslot]  <= 1'b0;
                job_update[cap_jslot] <= cap_update;
            end

            // Record responses
            valid_r2 <= rsp_valid && rsp_cpl;
            if (rsp_valid && rsp_cpl) begin
                jslot_r2 <= rsp_jslot;
                err_r2   <= rsp_err;
            end

            wr_cpl_valid <= valid_r2;
            if (valid_r2) begin
                wr_cpl_jslot  <= jslot_r2;
                wr_cpl_code   <= err_r2 ? CODE_WRITE_ERR : final_code;
                wr_cpl_cookie <= final_cookie;
                wr_cpl_detail <= err_r2 ? {{(DETAIL_W - ADDR_W) {1'b0}}, final_cpl_addr} : final_detail;
            end
        end
    end

    // Outstanding data bursts per slot
    genvar s;
    generate
        for (s = 0; s < NUM_JSLOTS; s = s + 1) begin : g_slot
            wire [JSLOT_W-1:0] slot_id  = s;
            wire               closed   = burst_push && (burst_jslot == slot_id);
            wire               row_closed = row_push && (row_jslot == slot_id);
            wire               answered = data_rsp && (rsp_jslot == slot_id);

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    job_count[s] <= {JOB_CNT_W{1'b0}};
                end else if (closed || row_closed || answered) begin
                    job_count[s] <= job_count[s] + {{(JOB_CNT_W - 1) {1'b0}}, closed} +
                                    {{(JOB_CNT_W - 1) {1'b0}}, row_closed} - {{(JOB_CNT_W - 1) {1'b0}}, answered};
                end
            end
        end
    endgenerate

    // Queue heads. A capture into an idle queue wins over the pick.
    genvar q;
    generate
        for (q = 0; q < NUM_QUEUES; q = q + 1) begin : g_queue
            wire [QUEUE_W-1:0] queue_id = q;

            always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                    queue_head[q] <= {JSEQ_W{1'b0}};
                end else if (cap_valid && (cap_queue == queue_id) && (cap_others == {JOBS_PER_QUEUE{1'b0}})) begin
                    queue_head[q] <= cap_jslot[JSEQ_W-1:0];
                end else if (fire_c0 && (grant_queue == queue_id)) begin
                    queue_head[q] <= queue_head[q] + 1'b1;
                end
            end
        end
    endgenerate

endmodule
