// Unit testbench of emp_wr with an AXI write slave and a reference memory image.
module tb_wr;

`include "emp_defs.vh"

    localparam int WATCHDOG_CYCLES = 3_000_000;
    localparam int STALL_CYCLES    = 50_000;
    localparam longint unsigned CPL_REGION = 48'h7000_0000_0000;
    localparam int SLOW_QUEUE = 3;
    localparam int FAST_QUEUE = 12;
    localparam int FAST_JOBS  = 12;
    localparam int SLOW_ROOM_LOW = 1000;   // the slow domain's room waits on its responses
    localparam int FAST_ROOM_LOW = 100;    // every other wait is far shorter

    logic clk;
    logic rst_n;

    initial begin
        clk = 1'b0;
        forever #5 clk = ~clk;
    end

    // DUT ports
    logic                    dfetch_job_valid;
    logic                    idx_job_ready;
    logic [JSLOT_W-1:0]      dfetch_job_jslot;
    logic [DIM_W-1:0]        dfetch_job_dim;
    logic [COUNT_W-1:0]      dfetch_job_num_bags;
    logic [ADDR_W-1:0]       dfetch_job_out_addr;
    logic                    dfetch_job_out_bf16;
    logic [COOKIE_W-1:0]     dfetch_job_cookie;
    logic [ADDR_W-1:0]       dfetch_job_cpl_addr;
    logic                    dfetch_job_phase;
    logic                    rob_bag_valid;
    logic [DOMAIN_W-1:0]     rob_bag_domain;
    logic [JSLOT_W-1:0]      rob_bag_jslot;
    logic [DIM_W-1:0]        rob_bag_dim;
    logic [NUM_DOMAINS-1:0]  wr_d_room;
    logic                    red_out_valid;
    logic                    wr_out_ready;
    logic [FIN_W-1:0]        red_out_data;
    logic [FIN_GROUP_W-1:0]  red_out_group;
    logic                    red_out_last;
    logic [RM_W-1:0]         red_out_meta;
    logic [AXI_ID_W-1:0]     axi_awid;
    logic [ADDR_W-1:0]       axi_awaddr;
    logic [AXI_LEN_W-1:0]    axi_awlen;
    logic [2:0]              axi_awsize;
    logic [1:0]              axi_awburst;
    logic                    axi_awlock;
    logic [3:0]              axi_awcache;
    logic [2:0]              axi_awprot;
    logic                    axi_awvalid;
    logic                    axi_awready;
    logic [AXI_DATA_W-1:0]   axi_wdata;
    logic [AXI_STRB_W-1:0]   axi_wstrb;
    logic                    axi_wlast;
    logic                    axi_wvalid;
    logic                    axi_wready;
    logic [AXI_ID_W-1:0]     axi_bid;
    logic [1:0]              axi_bresp;
    logic                    axi_bvalid;
    logic                    axi_bready;
    logic                    wr_cpl_valid;
    logic [JSLOT_W-1:0]      wr_cpl_jslot;
    logic [CODE_W-1:0]       wr_cpl_code;
    logic [COOKIE_W-1:0]     wr_cpl_cookie;
    logic [DETAIL_W-1:0]     wr_cpl_detail;
    logic                    dfetch_job_update;
    logic                    upd_out_valid;
    logic                    wr_upd_ready;
    logic [LINE_BITS-1:0]    upd_out_data;
    logic [RM_W-1:0]         upd_out_meta;
    logic [UPD_GROUP_W-1:0]  upd_out_index;
    logic                    upd_out_last;
    logic [FP_W-1:0]         upd_out_state;
    logic [NUM_QUEUES-1:0]   wr_q_uroom;
    logic                    rob_urow_valid;
    logic [JSLOT_W-1:0]      rob_urow_jslot;
    logic                    wr_ent_free_valid;
    logic [ENT_W-1:0]        wr_ent_free_idx;

    emp_wr dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .dfetch_job_valid    (dfetch_job_valid),
        .idx_job_ready       (idx_job_ready),
        .dfetch_job_jslot    (dfetch_job_jslot),
        .dfetch_job_dim      (dfetch_job_dim),
        .dfetch_job_num_bags (dfetch_job_num_bags),
        .dfetch_job_out_addr (dfetch_job_out_addr),
        .dfetch_job_out_bf16 (dfetch_job_out_bf16),
        .dfetch_job_cookie   (dfetch_job_cookie),
        .dfetch_job_cpl_addr (dfetch_job_cpl_addr),
        .dfetch_job_phase    (dfetch_job_phase),
        .rob_bag_valid       (rob_bag_valid),
        .rob_bag_domain      (rob_bag_domain),
        .rob_bag_jslot       (rob_bag_jslot),
        .rob_bag_dim         (rob_bag_dim),
        .wr_d_room           (wr_d_room),
        .red_out_valid       (red_out_valid),
        .wr_out_ready        (wr_out_ready),
        .red_out_data        (red_out_data),
        .red_out_group       (red_out_group),
        .red_out_last        (red_out_last),
        .red_out_meta        (red_out_meta),
        .axi_awid            (axi_awid),
        .axi_awaddr          (axi_awaddr),
        .axi_awlen           (axi_awlen),
        .axi_awsize          (axi_awsize),
        .axi_awburst         (axi_awburst),
        .axi_awlock          (axi_awlock),
        .axi_awcache         (axi_awcache),
        .axi_awprot          (axi_awprot),
        .axi_awvalid         (axi_awvalid),
        .axi_awready         (axi_awready),
        .axi_wdata           (axi_wdata),
        .axi_wstrb           (axi_wstrb),
        .axi_wlast           (axi_wlast),
        .axi_wvalid          (axi_wvalid),
        .axi_wready          (axi_wready),
        .axi_bid             (axi_bid),
        .axi_bresp           (axi_bresp),
        .axi_bvalid          (axi_bvalid),
        .axi_bready          (axi_bready),
        .wr_cpl_valid        (wr_cpl_valid),
        .wr_cpl_jslot        (wr_cpl_jslot),
        .wr_cpl_code         (wr_cpl_code),
        .wr_cpl_cookie       (wr_cpl_cookie),
        .wr_cpl_detail       (wr_cpl_detail),
        .dfetch_job_update   (dfetch_job_update),
        .upd_out_valid       (upd_out_valid),
        .wr_upd_ready        (wr_upd_ready),
        .upd_out_data        (upd_out_data),
        .upd_out_meta        (upd_out_meta),
        .upd_out_index       (upd_out_index),
        .upd_out_last        (upd_out_last),
        .upd_out_state       (upd_out_state),
        .wr_q_uroom          (wr_q_uroom),
        .rob_urow_valid      (rob_urow_valid),
        .rob_urow_jslot      (rob_urow_jslot),
        .wr_ent_free_valid   (wr_ent_free_valid),
        .wr_ent_free_idx     (wr_ent_free_idx)
    );

    // ------------------------------------------------------------------
    // Jobs
    typedef struct {
        int               queue;
        int               dim;
        int               num_bags;
        longint unsigned  out_addr;
        bit               bf16;
        longint unsigned  cookie;
        longint unsigned  cpl_addr;
        bit               phase;
        int               fault_bag;      // -1 when the job has no FAULT
        int               fault_code;
        longint unsigned  fault_detail;
        bit               fault_cuts;     // the faulting bag is released before the FAULT
        // progress
        int               jslot;
        bit               captured;
        bit               done;
        int               released;       // bag starts pulsed on rob_bag
        int               next_bag;
        bit               fault_sent;
        bit               end_sent;
        bit               werr_seen;
        longint unsigned  werr_addr;
        bit               cpl_err;
        int               open_writes;    // data bursts past AW without their B
        bit               record_sent;
        // update jobs
        bit               update;
        int               first_row;
        int               num_rows;
        int               fault_pos;      // rows written before the FAULT, -1 when none
        int               fault_entry;
        int               end_entry;
        int               announced;      // rows pulsed on rob_urow
        int               next_row;       // rows sent on upd_out
    } job_t;

    // Update rows
    typedef struct {
        int               job;
        longint unsigned  addr;
        int               dim;
        int               fmt;
        bit               state;
        logic [31:0]      state_value;
        int               seed;
        int               ent;
        int               bursts;
        int               answered;
        bit               freed;
        logic [RM_W-1:0]  junk;
    } row_t;

    row_t            urows[$];
    int              ent_row [0:NUM_ENTS-1];
    int              ents_free;

    job_t            jobs[$];
    int              pending[$];          // job numbers not yet broadcast
    int              slot_job [0:NUM_JSLOTS-1];
    int              queue_used [0:NUM_QUEUES-1];
    int              queue_seq [0:NUM_QUEUES-1];
    int              queue_order [0:NUM_QUEUES-1][$];
    int              jobs_done;
    int              queue_done [0:NUM_QUEUES-1];
    longint unsigned first_b_cycle [0:NUM_QUEUES-1];
    longint unsigned cycle;
    longint unsigned last_progress;
    int              present_job_number;
    bit              trace;

    // Knobs of the running phase
    int  aw_ready_pct;
    int  w_ready_pct;
    int  b_delay_max;
    int  red_valid_pct;
    int  job_ready_pct;
    bit  pick_newest;
    bit  pick_alternate;
    bit  first_cycle_job;
    int  bag_pulse_pct;
    int  release_ahead;

    // Output room: queue to domain map, fixed write latencies, room history
    int  queue_domain [0:NUM_QUEUES-1];
    int  b_delay_fixed [0:NUM_QUEUES-1];
    bit  room_fell [0:NUM_DOMAINS-1];
    int  room_low_run [0:NUM_DOMAINS-1];
    int  room_low_max [0:NUM_DOMAINS-1];
    int  red_stall_run;
    int  red_stall_max;
    int  lag_pulses;
    int  full_lags;
    int  pulses;
    bit [1:0] recent_pulses [0:NUM_DOMAINS-1];

    // Memory images and error regions
    byte unsigned    mem [longint unsigned];
    byte unsigned    exp_mem [longint unsigned];
    bit              unspec [longint unsigned];
    bit              edge_line [longint unsigned];
    longint unsigned err_base[$];
    longint unsigned err_size[$];
    int              err_resp[$];

    // ------------------------------------------------------------------
    // Reference values

    function automatic int unsigned mix32(int unsigned x);
        x = x ^ (x >> 16);
        x = x * 32'h7feb352d;
        x = x ^ (x >> 15);
        x = x * 32'h846ca68b;
        x = x ^ (x >> 16);
        return x;
    endfunction

    function automatic logic [31:0] element_value(int job, int bag, int element);
        int unsigned h;
        int unsigned r;
        h = mix32(job * 32'h9E37 + bag * 32'h85EB + element * 32'hC2B3 + 32'h1234567);
        r = mix32(h);
        case (h[3:0])
            4'd0: return 32'h0000_0000;
            4'd1: return 32'h8000_0000;
            4'd2: return {h[31], 8'hFF, 23'd0};
            4'd3: return {h[31], 8'hFF, r[22:0] | 23'd1};
            4'd4: return {h[31], 8'h00, r[22:0]};
            4'd5: return {h[31], r[30:17], 1'b0, 16'h8000};
            4'd6: return {h[31], r[30:17], 1'b1, 16'h8000};
            4'd7: return {h[31], 31'h7F7F_FFFF};
            4'd8: return {h[31], r[30:16], 16'h7FFF};
            4'd9: return {h[31], r[30:16], 16'h8001};
            default: return r;
        endcase
    endfunction

    // BF16 by the usual add-and-truncate, a different route from the RTL
    function automatic logic [15:0] expect_bf16(logic [31:0] x);
        logic [32:0] biased;
        if (x[30:23] == 8'hFF && x[22:0] != 0) return 16'h7FC0;
        biased = {1'b0, x} + 33'h7FFF + {32'd0, x[16]};
        return biased[31:16];
    endfunction

    function automatic logic [31:0] expect_fp32(logic [31:0] x);
        if (x[30:23] == 8'hFF && x[22:0] != 0) return 32'h7FC0_0000;
        return x;
    endfunction

    function automatic int out_bytes(int job);
        return jobs[job].bf16 ? 2 : 4;
    endfunction

    function automatic int bags_written(int job);
        return (jobs[job].fault_bag >= 0) ? jobs[job].fault_bag : jobs[job].num_bags;
    endfunction

    function automatic int error_resp_at(longint unsigned line_addr);
        for (int i = 0; i < err_base.size(); i++) begin
            if (line_addr + 64 > err_base[i] && line_addr < err_base[i] + err_size[i]) return err_resp[i];
        end
        return 0;
    endfunction

    // Output bytes of a job's bags before any fault
    function automatic void expect_job_output(int job);
        longint unsigned addr;
        int bytes;
        bytes = out_bytes(job);
        for (int b = 0; b < bags_written(job); b++) begin
            for (int e = 0; e < jobs[job].dim; e++) begin
                logic [31:0] value;
                addr = jobs[job].out_addr + longint'(b) * jobs[job].dim * bytes + e * bytes;
                value = jobs[job].bf16 ? {16'd0, expect_bf16(element_value(job, b, e))} :
                                         expect_fp32(element_value(job, b, e));
                for (int k = 0; k < bytes; k++) begin
                    if (exp_mem.exists(addr + k)) $fatal(1, "test setup: outputs overlap at %h", addr + k);
                    exp_mem[addr + k] = value[8*k+:8];
                end
            end
        end
        if (bags_written(job) > 0) begin
            edge_line[jobs[job].out_addr & ~64'h3F] = 1'b1;
            edge_line[(jobs[job].out_addr + longint'(bags_written(job)) * jobs[job].dim * bytes - 1) & ~64'h3F] = 1'b1;
        end
    endfunction

    // ------------------------------------------------------------------
    // Update rows: values, rounding and placement

    // Values that sit on the rounding edges of FP16 and BF16
    function automatic logic [31:0] edge_value(int unsigned pick, int unsigned r);
        logic sign;
        sign = r[31];
        case (pick % 28)
            0:  return 32'h0000_0000;
            1:  return 32'h8000_0000;
            2:  return {sign, 31'h477F_E000};                 // 65504, largest FP16
            3:  return {sign, 31'h477F_EFFF};                 // just below the FP16 overflow tie
            4:  return {sign, 31'h477F_F000};                 // 65520, tie to infinity
            5:  return {sign, 31'h4780_0000};                 // 65536
            6:  return {sign, 31'h7F7F_FFFF};                 // largest FP32, BF16 rounds to infinity
            7:  return {sign, 31'h7F80_0000};                 // infinity
            8:  return {sign, 8'hFF, r[22:0] | 23'd1};        // NaN, any payload
            9:  return {sign, 31'h3380_0000};                 // 2^-24, smallest FP16 subnormal
            10: return {sign, 31'h3300_0000};                 // 2^-25, tie to zero
            11: return {sign, 31'h3340_0000};                 // 1.5 * 2^-24, tie to 2^-23
            12: return {sign, 31'h3300_0001};                 // just above 2^-25
            13: return {sign, 31'h387F_C000};                 // largest FP16 subnormal
            14: return {sign, 31'h387F_E000};                 // tie between subnormal and 2^-14
            15: return {sign, 31'h3880_0000};                 // 2^-14
            16: return {sign, 8'h7F, r[22:14], 1'b0, 13'h1000};  // FP16 tie, even below
            17: return {sign, 8'h7F, r[22:14], 1'b1, 13'h1000};  // FP16 tie, odd below
            18: return {sign, 8'h80, r[22:17], 1'b0, 16'h8000};  // BF16 tie, even below
            19: return {sign, 8'h80, r[22:17], 1'b1, 16'h8000};  // BF16 tie, odd below
            20: return {sign, 8'h00, r[22:0]};                   // FP32 subnormal
            21: return {sign, 8'h00, 7'h00, 16'h8000};            // BF16 subnormal tie
            22: return {sign, 8'h00, 7'h01, 16'h8000};            // BF16 subnormal tie, odd
            23: return {sign, 8'h67, r[22:0]};                   // below every FP16 subnormal
            24: return {sign, 8'h66, r[22:0]};                   // FP16 subnormal range, shift 25
            25: return {sign, 8'h6C, r[22:0]};                   // FP16 subnormal range
            26: return {sign, 8'h70, r[22:0]};                   // FP16 subnormal range, shift 14
            default: return {sign, 8'h8E, r[22:0]};              // near the top of FP16
        endcase
    endfunction

    function automatic logic [31:0] update_value(int row, int element);
        int unsigned h;
        int unsigned r;
        h = mix32(urows[row].seed * 32'h9E37 + element * 32'hC2B3 + 32'h5A5A5A5);
        r = mix32(h);
        if (h[2:0] < 3) return edge_value(h >> 8, r);
        if (h[2:0] == 3) return r;
        return {r[31], 8'd100 + 8'(r[29:24] % 48), r[22:0]};
    endfunction

    // FP16 by scaling in real arithmetic, a different route from the RTL
    function automatic logic [15:0] expect_fp16(logic [31:0] x);
        real magnitude;
        real quantum;
        real scaled;
        real whole;
        int  exponent;
        int  count;
        logic [15:0] bits;
        if (x[30:23] == 8'hFF) return (x[22:0] != 0) ? 16'h7E00 : {x[31], 15'h7C00};
        exponent = int'(x[30:23]);
        magnitude = (exponent == 0) ? real'(x[22:0]) * (2.0 ** -149) :
                                      real'({1'b1, x[22:0]}) * (2.0 ** (exponent - 150));
        if (magnitude >= 65520.0) return {x[31], 15'h7C00};
        quantum = (exponent >= 113) ? 2.0 ** (exponent - 137) : 2.0 ** -24;
        scaled = magnitude / quantum;
        whole = $floor(scaled);
        count = int'(whole);
        if (scaled - whole > 0.5 || (scaled - whole == 0.5 && count % 2 == 1)) count++;
        if (exponent >= 113) bits = 16'((exponent - 112) << 10) + 16'(count - 1024);
        else bits = 16'(count);
        return {x[31], bits[14:0]};
    endfunction

    function automatic int row_bytes(int row);
        return urows[row].dim * ((urows[row].fmt == FMT_FP32) ? 4 : 2);
    endfunction

    function automatic longint unsigned row_stop(int row);
        return urows[row].addr + row_bytes(row) + (urows[row].state ? 4 : 0);
    endfunction

    function automatic int rows_written(int job);
        return (jobs[job].fault_pos >= 0) ? jobs[job].fault_pos : jobs[job].num_rows;
    endfunction

    function automatic void expect_row_output(int row);
        longint unsigned addr;
        logic [31:0] value;
        int bytes;
        bytes = (urows[row].fmt == FMT_FP32) ? 4 : 2;
        for (int e = 0; e < urows[row].dim; e++) begin
            value = update_value(row, e);
            if (urows[row].fmt == FMT_FP16) value = {16'd0, expect_fp16(value)};
            if (urows[row].fmt == FMT_BF16) value = {16'd0, expect_bf16(value)};
            addr = urows[row].addr + e * bytes;
            for (int k = 0; k < bytes; k++) begin
                if (exp_mem.exists(addr + k)) $fatal(1, "test setup: rows overlap at %h", addr + k);
                exp_mem[addr + k] = value[8*k+:8];
            end
        end
        if (urows[row].state) begin
            for (int k = 0; k < 4; k++) exp_mem[row_stop(row) - 4 + k] = urows[row].state_value[8*k+:8];
        end
        for (longint unsigned line = urows[row].addr & ~64'h3F; line < row_stop(row); line += 64) edge_line[line] = 1'b1;
        urows[row].bursts = ((urows[row].addr >> 12) != ((row_stop(row) - 1) >> 12)) ? 2 : 1;
    endfunction

    // The written row that a burst belongs to, -1 for none
    function automatic int row_of(longint unsigned addr, int queue);
        for (int j = 0; j < jobs.size(); j++) begin
            if (!jobs[j].update || !jobs[j].captured || jobs[j].done || jobs[j].queue != queue) continue;
            for (int r = jobs[j].first_row; r < jobs[j].first_row + rows_written(j); r++) begin
                if (addr + 64 > urows[r].addr && addr < row_stop(r)) return r;
            end
        end
        return -1;
    endfunction

    function automatic bit job_has_write_error(int job);
        longint unsigned first;
        longint unsigned last;
        if (jobs[job].update) begin
            for (int r = jobs[job].first_row; r < jobs[job].first_row + rows_written(job); r++) begin
                for (longint unsigned line = urows[r].addr & ~64'h3F; line < row_stop(r); line += 64) begin
                    if (error_resp_at(line) != 0) return 1;
                end
            end
            return 0;
        end
        if (bags_written(job) == 0) return 0;
        first = jobs[job].out_addr & ~64'h3F;
        last = jobs[job].out_addr + longint'(bags_written(job)) * jobs[job].dim * out_bytes(job) - 1;
        for (longint unsigned line = first; line <= last; line += 64) begin
            if (error_resp_at(line) != 0) return 1;
        end
        return 0;
    endfunction

    function automatic longint unsigned first_error_line(int job);
        longint unsigned first;
        first = jobs[job].out_addr & ~64'h3F;
        for (longint unsigned line = first; ; line += 64) begin
            if (error_resp_at(line) != 0) return line;
        end
    endfunction

    function automatic int owner_of(longint unsigned addr, int queue);
        int row;
        row = row_of(addr & ~64'h3F, queue);
        if (row >= 0) return urows[row].job;
        for (int j = 0; j < jobs.size(); j++) begin
            longint unsigned lo;
            longint unsigned hi;
            if (jobs[j].update || !jobs[j].captured || jobs[j].done || jobs[j].queue != queue) continue;
            lo = jobs[j].out_addr & ~64'h3F;
            hi = jobs[j].out_addr + longint'(jobs[j].num_bags) * jobs[j].dim * out_bytes(j);
            if (addr >= lo && addr < hi) return j;
        end
        return -1;
    endfunction

    // ------------------------------------------------------------------
    // Job setup

    int              job_serial;
    longint unsigned region_next;

    function automatic int add_job(int queue, int dim, int num_bags, int offset16, bit bf16,
                                   int fault_bag);
        job_t j;
        j.queue = queue;
        j.dim = dim;
        j.num_bags = num_bags;
        j.out_addr = region_next + offset16 * 16;
        region_next += 64'h1_0000;
        j.bf16 = bf16;
        j.cookie = {$urandom, $urandom};
        j.cpl_addr = CPL_REGION + 16 * job_serial;
        job_serial++;
        j.phase = $urandom_range(0, 1);
        j.fault_bag = fault_bag;
        case ($urandom_range(0, 4))
            0: j.fault_code = CODE_INDEX_OOB;
            1: j.fault_code = CODE_BAD_OFFSETS;
            2: j.fault_code = CODE_ROW_READ;
            3: j.fault_code = CODE_ABORTED;
            default: j.fault_code = CODE_BAD_SLOT;
        endcase
        j.fault_detail = {$urandom, $urandom};
        j.fault_cuts = $urandom_range(0, 1);
        j.released = 0;
        j.jslot = -1;
        j.captured = 0;
        j.done = 0;
        j.next_bag = 0;
        j.fault_sent = 0;
        j.end_sent = 0;
        j.werr_seen = 0;
        j.werr_addr = 0;
        j.cpl_err = 0;
        j.open_writes = 0;
        j.record_sent = 0;
        j.update = 0;
        j.first_row = 0;
        j.num_rows = 0;
        j.fault_pos = -1;
        j.announced = 0;
        j.next_row = 0;
        jobs.push_back(j);
        expect_job_output(jobs.size() - 1);
        pending.push_back(jobs.size() - 1);
        return jobs.size() - 1;
    endfunction

    // An update job of rows at the given addresses. A FAULT after fault_pos
    // rows stops it, and rows from there on are never released.
    function automatic int add_update_job(int queue, longint unsigned addrs[$], int dim, int fmt, bit state,
                                          int fault_pos);
        job_t j;
        j.queue = queue;
        j.dim = dim;
        j.num_bags = 1;
        j.out_addr = 0;
        j.bf16 = 0;
        j.cookie = {$urandom, $urandom};
        j.cpl_addr = CPL_REGION + 16 * job_serial;
        job_serial++;
        j.phase = $urandom_range(0, 1);
        j.fault_bag = -1;
        j.fault_code = ($urandom_range(0, 1) == 0) ? CODE_ROW_READ : CODE_ABORTED;
        j.fault_detail = {$urandom, $urandom};
        j.fault_cuts = 0;
        j.released = 0;
        j.jslot = -1;
        j.captured = 0;
        j.done = 0;
        j.next_bag = 0;
        j.fault_sent = 0;
        j.end_sent = 0;
        j.werr_seen = 0;
        j.werr_addr = 0;
        j.cpl_err = 0;
        j.open_writes = 0;
        j.record_sent = 0;
        j.update = 1;
        j.first_row = urows.size();
        j.num_rows = addrs.size();
        j.fault_pos = fault_pos;
        j.fault_entry = $urandom_range(0, 24'hFFFFFF);
        j.end_entry = $urandom_range(0, 24'hFFFFFF);
        j.announced = 0;
        j.next_row = 0;
        jobs.push_back(j);
        foreach (addrs[a]) begin
            row_t r;
            r.job = jobs.size() - 1;
            r.addr = addrs[a];
            r.dim = (dim > 0) ? dim : random_dim();
            r.fmt = (fmt >= 0) ? fmt : $urandom_range(0, 2);
            r.state = state;
            r.state_value = update_value_seedless($urandom);
            r.seed = $urandom;
            r.ent = -1;
            r.bursts = 0;
            r.answered = 0;
            r.freed = 0;
            r.junk = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            urows.push_back(r);
            if (a < ((fault_pos >= 0) ? fault_pos : addrs.size())) expect_row_output(urows.size() - 1);
        end
        pending.push_back(jobs.size() - 1);
        return jobs.size() - 1;
    endfunction

    function automatic logic [31:0] update_value_seedless(int unsigned h);
        return edge_value(h >> 4, mix32(h));
    endfunction

    // Rows of a fresh region: every row starts at a random word of its line,
    // and with cross_page set the rows straddle 4 KB boundaries
    function automatic void row_addresses(int count, int dim, int fmt, bit state, bit cross_page,
                                          ref longint unsigned addrs[$]);
        longint unsigned base;
        int bytes;
        addrs.delete();
        base = region_next;
        region_next += 64'h4_0000;
        bytes = ((dim > 0) ? dim : 512) * ((fmt == FMT_FP32 || fmt < 0) ? 4 : 2) + 4;
        for (int n = 0; n < count; n++) begin
            if (cross_page) begin
                addrs.push_back(base + 64'h1000 * (n + 1) - 4 * $urandom_range(1, (bytes - 4) / 4));
            end else begin
                addrs.push_back(base + 64'h1000 * n + 4 * $urandom_range(0, 15));
            end
        end
    endfunction

    function automatic int random_dim();
        case ($urandom_range(0, 5))
            0: return 8;
            1: return 8 * $urandom_range(1, 4);
            2: return 128;
            3: return 512;
            default: return 8 * $urandom_range(1, 64);
        endcase
    endfunction

    function automatic void add_error(longint unsigned base, longint unsigned size, int resp);
        err_base.push_back(base);
        err_size.push_back(size);
        err_resp.push_back(resp);
    endfunction

    // ------------------------------------------------------------------
    // Everything below runs in one clocked block, so the model has no races

    typedef struct {
        int unsigned     id;
        longint unsigned addr;
        int              len;
    } aw_t;

    typedef struct {
        logic [AXI_DATA_W-1:0] data;
        logic [AXI_STRB_W-1:0] strb;
        logic                  last;
    } w_t;

    typedef struct {
        int              resp;
        longint unsigned due;
    } b_t;

    aw_t aw_queue[$];
    w_t  w_queue[$];
    b_t  b_queue [0:NUM_QUEUES-1][$];
    int  aw_owner [0:NUM_QUEUES-1][$];    // job of each write per ID, -1 for a record
    int  aw_row [0:NUM_QUEUES-1][$];      // update row of each write per ID, -1 for others

    // W rate of update rows
    bit  w_counting;
    int  w_beats;
    int  w_busy_cycles;
    longint unsigned w_first_cycle;

    // upd_out driver state
    int  upd_job;
    int  upd_kind;
    int  upd_row;
    int  upd_group;
    int  upd_valid_pct;
    int  upd_stall_run;
    int  upd_stall_max;
    int  urow_ahead;
    int  urow_pulse_pct;

    // red_out driver state
    int  red_job;
    int  red_bag;
    int  red_group;
    int  red_kind;
    int  alternate_last;

    task automatic clear_model();
        jobs.delete();
        pending.delete();
        for (int s = 0; s < NUM_JSLOTS; s++) slot_job[s] = -1;
        for (int q = 0; q < NUM_QUEUES; q++) begin
            queue_used[q] = 0;
            queue_order[q].delete();
            b_queue[q].delete();
            aw_owner[q].delete();
        end
        jobs_done = 0;
        aw_queue.delete();
        w_queue.delete();
        mem.delete();
        exp_mem.delete();
        unspec.delete();
        edge_line.delete();
        err_base.delete();
        err_size.delete();
        err_resp.delete();
        red_job = -1;
        urows.delete();
        for (int e = 0; e < NUM_ENTS; e++) ent_row[e] = -1;
        ents_free = NUM_ENTS;
        upd_job = -1;
        for (int q = 0; q < NUM_QUEUES; q++) aw_row[q].delete();
    endtask

    task automatic present_job();
        int idx;
        int j;
        idx = -1;
        for (int p = 0; p < pending.size(); p++) begin
            if (queue_used[jobs[pending[p]].queue] < JOBS_PER_QUEUE) begin
                idx = p;
                break;
            end
        end
        if (idx < 0) return;
        j = pending[idx];
        pending.delete(idx);
        queue_used[jobs[j].queue]++;
        jobs[j].jslot = jobs[j].queue * JOBS_PER_QUEUE + queue_seq[jobs[j].queue];
        queue_seq[jobs[j].queue] = (queue_seq[jobs[j].queue] + 1) % JOBS_PER_QUEUE;
        dfetch_job_valid    <= 1'b1;
        dfetch_job_jslot    <= jobs[j].jslot[JSLOT_W-1:0];
        dfetch_job_dim      <= jobs[j].dim[DIM_W-1:0];
        dfetch_job_num_bags <= jobs[j].num_bags[COUNT_W-1:0];
        dfetch_job_out_addr <= jobs[j].out_addr[ADDR_W-1:0];
        dfetch_job_out_bf16 <= jobs[j].bf16;
        dfetch_job_cookie   <= jobs[j].cookie;
        dfetch_job_cpl_addr <= jobs[j].cpl_addr[ADDR_W-1:0];
        dfetch_job_phase    <= jobs[j].phase;
        dfetch_job_update   <= jobs[j].update;
        present_job_number  = j;
    endtask

    // Bags a job releases: all of them, or up to its FAULT
    function automatic int release_limit(int j);
        if (jobs[j].fault_bag < 0) return jobs[j].num_bags;
        return jobs[j].fault_bag + int'(jobs[j].fault_cuts);
    endfunction

    // The next bag, FAULT or END may go out once emp_rob would have released it
    function automatic bit job_has_work(int j);
        if (jobs[j].update || !jobs[j].captured || jobs[j].end_sent) return 0;
        if (jobs[j].fault_bag >= 0 && jobs[j].next_bag == jobs[j].fault_bag && !jobs[j].fault_sent) begin
            return jobs[j].released == release_limit(j);
        end
        if (!jobs[j].fault_sent && jobs[j].next_bag < jobs[j].num_bags) return jobs[j].next_bag < jobs[j].released;
        return 1;
    endfunction

    // Bags released and not yet sent on red_out, per domain
    function automatic int released_ahead(int domain);
        int ahead;
        ahead = 0;
        for (int j = 0; j < jobs.size(); j++) begin
            if (!jobs[j].captured || jobs[j].fault_sent || jobs[j].end_sent) continue;
            if (queue_domain[jobs[j].queue] == domain) ahead += jobs[j].released - jobs[j].next_bag;
        end
        return ahead;
    endfunction

    // Pick the job whose next bag, FAULT or END goes out
    function automatic int pick_red_job();
        int candidates[$];
        for (int j = 0; j < jobs.size(); j++) begin
            if (job_has_work(j)) candidates.push_back(j);
        end
        if (candidates.size() == 0) return -1;
        if (pick_newest) return candidates[candidates.size() - 1];
        if (pick_alternate) begin
            foreach (candidates[c]) begin
                if (candidates[c] > alternate_last) begin
                    alternate_last = candidates[c];
                    return candidates[c];
                end
            end
            alternate_last = candidates[0];
            return candidates[0];
        end
        return candidates[$urandom_range(0, candidates.size() - 1)];
    endfunction

    task automatic drive_red_item();
        logic [RM_W-1:0] meta;
        logic [FIN_W-1:0] data;
        meta = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        meta[RM_JSLOT_LSB+:JSLOT_W] = jobs[red_job].jslot[JSLOT_W-1:0];
        meta[RM_KIND_LSB+:KIND_W] = red_kind[KIND_W-1:0];
        meta[RM_DIM_LSB+:DIM_W] = jobs[red_job].dim[DIM_W-1:0];
        for (int i = 0; i < FIN_ELEMS; i++) data[i*FP_W+:FP_W] = {$urandom};
        red_out_last <= 1'b0;
        red_out_group <= '0;
        if (red_kind == KIND_ROW) begin
            meta[RM_BAG_LSB+:BAG_W] = red_bag[BAG_W-1:0];
            for (int i = 0; i < FIN_ELEMS; i++) begin
                data[i*FP_W+:FP_W] = element_value(red_job, red_bag, red_group * FIN_ELEMS + i);
            end
            red_out_group <= red_group[FIN_GROUP_W-1:0];
            red_out_last <= (red_group == jobs[red_job].dim / FIN_ELEMS - 1);
        end else if (red_kind == KIND_FAULT) begin
            meta[RM_BAG_LSB+:BAG_W] = jobs[red_job].fault_bag[BAG_W-1:0];
            meta[RM_CODE_LSB+:CODE_W] = jobs[red_job].fault_code[CODE_W-1:0];
            meta[RM_DETAIL_LSB+:DETAIL_W] = jobs[red_job].fault_detail;
        end
        red_out_valid <= 1'b1;
        red_out_meta <= meta;
        red_out_data <= data;
    endtask

    // Start the next unit of a job: a bag, its FAULT or its END
    task automatic start_unit(int j);
        red_job = j;
        red_group = 0;
        if (jobs[j].fault_bag >= 0 && jobs[j].next_bag == jobs[j].fault_bag && !jobs[j].fault_sent) begin
            red_kind = KIND_FAULT;
        end else if (!jobs[j].fault_sent && jobs[j].next_bag < jobs[j].num_bags) begin
            red_kind = KIND_ROW;
            red_bag = jobs[j].next_bag;
        end else begin
            red_kind = KIND_END;
        end
    endtask

    // One red_out item was taken
    task automatic red_item_taken();
        if (red_kind == KIND_ROW) begin
            if (red_group == jobs[red_job].dim / FIN_ELEMS - 1) begin
                jobs[red_job].next_bag++;
                red_job = -1;
            end else begin
                red_group++;
            end
        end else begin
            if (red_kind == KIND_FAULT) jobs[red_job].fault_sent = 1;
            else jobs[red_job].end_sent = 1;
            red_job = -1;
        end
    endtask

    // Update jobs whose next row, FAULT or END may go out on upd_out
    function automatic bit update_has_work(int j);
        if (!jobs[j].update || !jobs[j].captured || jobs[j].end_sent) return 0;
        if (jobs[j].next_row < jobs[j].announced) return 1;
        return jobs[j].next_row == rows_written(j);
    endfunction

    task automatic start_update_unit(int j);
        upd_job = j;
        upd_group = 0;
        if (jobs[j].next_row < rows_written(j)) begin
            upd_kind = KIND_UPD;
            upd_row = jobs[j].first_row + jobs[j].next_row;
        end else if (jobs[j].fault_pos >= 0 && !jobs[j].fault_sent) begin
            upd_kind = KIND_FAULT;
        end else begin
            upd_kind = KIND_END;
        end
    endtask

    function automatic int row_groups(int row);
        return (urows[row].dim + UPD_LANES - 1) / UPD_LANES;
    endfunction

    task automatic drive_update_item();
        logic [RM_W-1:0] meta;
        logic [LINE_BITS-1:0] data;
        for (int i = 0; i < UPD_LANES; i++) data[i*FP_W+:FP_W] = {$urandom};
        upd_out_state <= {$urandom};
        upd_out_index <= '0;
        upd_out_last <= 1'b1;
        if (upd_kind == KIND_UPD) begin
            meta = urows[upd_row].junk;
            meta[RM_FMT_LSB+:FMT_W] = urows[upd_row].fmt[FMT_W-1:0];
            meta[RM_DIM_LSB+:DIM_W] = urows[upd_row].dim[DIM_W-1:0];
            meta[RM_STATE_BIT] = urows[upd_row].state;
            meta[RM_ENT_LSB+:ENT_W] = urows[upd_row].ent[ENT_W-1:0];
            meta[RM_DETAIL_LSB+:ADDR_W] = urows[upd_row].addr[ADDR_W-1:0];
            for (int i = 0; i < UPD_LANES; i++) begin
                if (upd_group * UPD_LANES + i < urows[upd_row].dim) begin
                    data[i*FP_W+:FP_W] = update_value(upd_row, upd_group * UPD_LANES + i);
                end
            end
            if (urows[upd_row].state) upd_out_state <= urows[upd_row].state_value;
            upd_out_index <= upd_group[UPD_GROUP_W-1:0];
            upd_out_last <= (upd_group == row_groups(upd_row) - 1);
        end else begin
            meta = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            if (upd_kind == KIND_FAULT) begin
                meta[RM_CODE_LSB+:CODE_W] = jobs[upd_job].fault_code[CODE_W-1:0];
                meta[RM_DETAIL_LSB+:DETAIL_W] = jobs[upd_job].fault_detail;
                meta[RM_ENTRY_LSB+:IDX_ENTRY_W] = jobs[upd_job].fault_entry[IDX_ENTRY_W-1:0];
            end else begin
                meta[RM_ENTRY_LSB+:IDX_ENTRY_W] = jobs[upd_job].end_entry[IDX_ENTRY_W-1:0];
            end
        end
        meta[RM_KIND_LSB+:KIND_W] = upd_kind[KIND_W-1:0];
        meta[RM_JSLOT_LSB+:JSLOT_W] = jobs[upd_job].jslot[JSLOT_W-1:0];
        upd_out_valid <= 1'b1;
        upd_out_meta <= meta;
        upd_out_data <= data;
    endtask

    task automatic update_item_taken();
        if (upd_kind == KIND_UPD) begin
            if (upd_group == row_groups(upd_row) - 1) begin
                jobs[upd_job].next_row++;
                upd_job = -1;
            end else begin
                upd_group++;
            end
        end else begin
            if (upd_kind == KIND_FAULT) jobs[upd_job].fault_sent = 1;
            else jobs[upd_job].end_sent = 1;
            upd_job = -1;
        end
    endtask

    // AXI slave: pair AW with its W beats, write memory, queue the response
    task automatic slave_commit();
        aw_t aw;
        int resp;
        int owner;
        while (aw_queue.size() > 0 && w_queue.size() > aw_queue[0].len) begin
            aw = aw_queue.pop_front();
            resp = 0;
            for (int i = 0; i <= aw.len; i++) begin
                if (w_queue[i].last != (i == aw.len)) $fatal(1, "WLAST wrong on beat %0d of burst at %h", i, aw.addr);
                if (error_resp_at(aw.addr + 64 * i) != 0) resp = error_resp_at(aw.addr + 64 * i);
            end
            for (int i = 0; i <= aw.len; i++) begin
                w_t w;
                longint unsigned line;
                w = w_queue.pop_front();
                line = aw.addr + 64 * i;
                if (w.strb != '1 && !edge_line.exists(line) && line < CPL_REGION) begin
                    $fatal(1, "partial beat inside a job's output at %h (strb %h)", line, w.strb);
                end
                for (int k = 0; k < 64; k++) begin
                    if (!w.strb[k]) continue;
                    if (resp != 0) begin
                        unspec[line + k] = 1'b1;
                    end else begin
                        if (mem.exists(line + k)) $fatal(1, "byte %h written twice", line + k);
                        mem[line + k] = w.data[8*k+:8];
                    end
                end
            end
            if (resp != 0) begin
                if (aw.addr >= CPL_REGION) begin
                    for (int j = 0; j < jobs.size(); j++) begin
                        if (jobs[j].captured && !jobs[j].done && (jobs[j].cpl_addr & ~64'h3F) == aw.addr &&
                            jobs[j].queue == aw.id) begin
                            jobs[j].cpl_err = 1;
                        end
                    end
                end else begin
                    owner = owner_of(aw.addr + 63, aw.id);
                    if (owner < 0) owner = owner_of(aw.addr, aw.id);
                    if (owner < 0) $fatal(1, "errored burst at %h belongs to no job", aw.addr);
                    if (!jobs[owner].werr_seen) begin
                        jobs[owner].werr_seen = 1;
                        jobs[owner].werr_addr = aw.addr;
                    end
                end
            end
            b_queue[aw.id].push_back('{resp: resp, due: cycle + ((b_delay_fixed[aw.id] >= 0) ? b_delay_fixed[aw.id] :
                                                                   $urandom_range(0, b_delay_max))});
            if (trace) $display("%0d commit id %0d addr %h", cycle, aw.id, aw.addr);
        end
    endtask

    function automatic void dump_state();
        $display("pending %0d, done %0d of %0d, aw %0d, w %0d", pending.size(), jobs_done, jobs.size(),
                 aw_queue.size(), w_queue.size());
        for (int j = 0; j < jobs.size(); j++) begin
            if (jobs[j].done) continue;
            $display("job %0d queue %0d slot %0d captured %0d released %0d bag %0d of %0d fault %0d end %0d",
                     j, jobs[j].queue, jobs[j].jslot, jobs[j].captured, jobs[j].released, jobs[j].next_bag,
                     jobs[j].num_bags, jobs[j].fault_sent, jobs[j].end_sent);
        end
        for (int q = 0; q < NUM_QUEUES; q++) begin
            $display("queue %0d domain %0d load %0d bags %0d", q, queue_domain[q], dut.u_room.queue_load[q],
                     dut.u_room.queue_bags[q]);
        end
        $display("room %b", wr_d_room);
    endfunction

    // Expected completion of a job
    task automatic check_completion(int j);
        logic [CODE_W-1:0]   code;
        logic [DETAIL_W-1:0] detail;
        int                  bag;
        logic [127:0]        record;
        bit                  werr_expected;

        werr_expected = job_has_write_error(j);
        if (werr_expected != jobs[j].werr_seen) $fatal(1, "job %0d write error seen %0d, expected %0d", j, jobs[j].werr_seen, werr_expected);
        if (jobs[j].update) begin
            if (jobs[j].fault_pos >= 0) begin
                code = jobs[j].fault_code[CODE_W-1:0];
                detail = jobs[j].fault_detail;
                bag = jobs[j].fault_entry;
            end else begin
                code = werr_expected ? CODE_WRITE_ERR : CODE_OK;
                detail = werr_expected ? jobs[j].werr_addr : 0;
                bag = jobs[j].end_entry;
            end
            if (werr_expected && !(row_of(jobs[j].werr_addr, jobs[j].queue) >= 0 &&
                                   urows[row_of(jobs[j].werr_addr, jobs[j].queue)].job == j &&
                                   jobs[j].werr_addr[5:0] == 0)) begin
                $fatal(1, "job %0d WRITE_ERR address %h is not a burst of its rows", j, jobs[j].werr_addr);
            end
        end else if (jobs[j].fault_bag >= 0) begin
            code = jobs[j].fault_code[CODE_W-1:0];
            detail = jobs[j].fault_detail;
            bag = jobs[j].fault_bag;
        end else if (werr_expected) begin
            longint unsigned first;
            first = first_error_line(j);
            code = CODE_WRITE_ERR;
            detail = jobs[j].werr_addr;
            bag = jobs[j].num_bags;
            if (!(jobs[j].werr_addr <= first && first < jobs[j].werr_addr + 16 * 64 && jobs[j].werr_addr[5:0] == 0 &&
                  (jobs[j].werr_addr >> 12) == (first >> 12))) begin
                $fatal(1, "job %0d WRITE_ERR burst %h does not cover first bad line %h", j, jobs[j].werr_addr, first);
            end
        end else begin
            code = CODE_OK;
            detail = 0;
            bag = jobs[j].num_bags;
        end

        // Record image
        record = {8'd0, bag[23:0], jobs[j].phase, 22'd0, jobs[j].update && werr_expected, code, jobs[j].cookie};
        if (error_resp_at(jobs[j].cpl_addr & ~64'h3F) == 0) begin
            for (int k = 0; k < 16; k++) exp_mem[jobs[j].cpl_addr + k] = record[8*k+:8];
        end else begin
            if (!jobs[j].cpl_err) $fatal(1, "job %0d record write error not seen", j);
            code = CODE_WRITE_ERR;
            detail = jobs[j].cpl_addr;
        end

        if (wr_cpl_code !== code || wr_cpl_detail !== detail || wr_cpl_cookie !== jobs[j].cookie) begin
            $fatal(1, "job %0d completion: code %h detail %h cookie %h, expected %h %h %h", j,
                   wr_cpl_code, wr_cpl_detail, wr_cpl_cookie, code, detail, jobs[j].cookie);
        end
    endtask

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dfetch_job_valid <= 1'b0;
            idx_job_ready    <= 1'b0;
            red_out_valid    <= 1'b0;
            axi_awready      <= 1'b0;
            axi_wready       <= 1'b0;
            axi_bvalid       <= 1'b0;
            axi_bid          <= '0;
            axi_bresp        <= '0;
            aw_queue.delete();
            w_queue.delete();
            for (int q = 0; q < NUM_QUEUES; q++) begin
                b_queue[q].delete();
                aw_owner[q].delete();
            end
            red_job = -1;
            upd_out_valid <= 1'b0;
            upd_job = -1;
            for (int q = 0; q < NUM_QUEUES; q++) aw_row[q].delete();
            if (first_cycle_job && pending.size() > 0) begin
                present_job();
                idx_job_ready <= 1'b1;
            end
        end else begin
            cycle++;

            // Completions
            if (wr_cpl_valid) begin
                int j;
                int q;
                j = slot_job[wr_cpl_jslot];
                if (j < 0) $fatal(1, "completion on idle slot %0d", wr_cpl_jslot);
                q = jobs[j].queue;
                if (queue_order[q].size() == 0 || queue_order[q][0] != j) $fatal(1, "completion of job %0d out of ring order", j);
                void'(queue_order[q].pop_front());
                check_completion(j);
                jobs[j].done = 1;
                queue_done[q]++;
                slot_job[wr_cpl_jslot] = -1;
                queue_used[q]--;
                jobs_done++;
                last_progress = cycle;
            end

            // Job broadcast
            if (dfetch_job_valid && idx_job_ready) begin
                int j;
                j = present_job_number;
                if (slot_job[jobs[j].jslot] >= 0) $fatal(1, "test setup: slot %0d reused early", jobs[j].jslot);
                slot_job[jobs[j].jslot] = j;
                jobs[j].captured = 1;
                queue_order[jobs[j].queue].push_back(j);
                dfetch_job_valid <= 1'b0;
                last_progress = cycle;
            end
            idx_job_ready <= ($urandom_range(0, 99) < job_ready_pct);
            if (!dfetch_job_valid || idx_job_ready) begin
                if (pending.size() > 0 && $urandom_range(0, 3) != 0) present_job();
            end

            // red_out
            if (red_out_valid && wr_out_ready) begin
                red_item_taken();
                red_out_valid <= 1'b0;
                last_progress = cycle;
            end
            if (!red_out_valid || wr_out_ready) begin
                if ($urandom_range(0, 99) < red_valid_pct) begin
                    if (red_job < 0) begin
                        int j;
                        j = pick_red_job();
                        if (j >= 0) start_unit(j);
                    end
                    if (red_job >= 0) drive_red_item();
                end
            end

            // upd_out
            upd_stall_run = (upd_out_valid && !wr_upd_ready) ? upd_stall_run + 1 : 0;
            if (upd_stall_run > upd_stall_max) upd_stall_max = upd_stall_run;
            if (upd_out_valid && wr_upd_ready) begin
                update_item_taken();
                upd_out_valid <= 1'b0;
                last_progress = cycle;
            end
            if (!upd_out_valid || wr_upd_ready) begin
                if ($urandom_range(0, 99) < upd_valid_pct) begin
                    if (upd_job < 0) begin
                        int candidates[$];
                        candidates.delete();
                        for (int k = 0; k < jobs.size(); k++) begin
                            if (update_has_work(k)) candidates.push_back(k);
                        end
                        if (candidates.size() > 0) start_update_unit(candidates[$urandom_range(0, candidates.size() - 1)]);
                    end
                    if (upd_job >= 0) drive_update_item();
                end
            end

            // Entry frees, once per row after the response of its last burst
            if (wr_ent_free_valid) begin
                int r;
                r = ent_row[wr_ent_free_idx];
                if (r < 0) $fatal(1, "entry %0d freed, no row holds it", wr_ent_free_idx);
                if (urows[r].answered != urows[r].bursts) begin
                    $fatal(1, "entry of row at %h freed after %0d of %0d responses", urows[r].addr, urows[r].answered,
                           urows[r].bursts);
                end
                urows[r].freed = 1'b1;
                ent_row[wr_ent_free_idx] = -1;
                ents_free++;
            end

            // AW and W
            if (axi_awvalid && axi_awready) begin
                int owner;
                owner = -1;
                if (axi_awaddr >= CPL_REGION) begin
                    // Records leave in ring order, so this one is the queue's
                    // oldest job without a record.
                    int k;
                    k = -1;
                    foreach (queue_order[axi_awid[QUEUE_W-1:0]][n]) begin
                        if (!jobs[queue_order[axi_awid[QUEUE_W-1:0]][n]].record_sent) begin
                            k = queue_order[axi_awid[QUEUE_W-1:0]][n];
                            break;
                        end
                    end
                    if (k < 0 || (jobs[k].cpl_addr & ~64'h3F) != axi_awaddr) $fatal(1, "record at %h out of ring order", axi_awaddr);
                    if (jobs[k].open_writes != 0) begin
                        $fatal(1, "record of job %0d issued with %0d data bursts still waiting for B", k, jobs[k].open_writes);
                    end
                    jobs[k].record_sent = 1'b1;
                end else begin
                    owner = owner_of(axi_awaddr + 63, axi_awid);
                    if (owner < 0) owner = owner_of(axi_awaddr, axi_awid);
                    if (owner < 0) $fatal(1, "burst at %h belongs to no job", axi_awaddr);
                    jobs[owner].open_writes++;
                end
                aw_owner[axi_awid[QUEUE_W-1:0]].push_back(owner);
                aw_row[axi_awid[QUEUE_W-1:0]].push_back((axi_awaddr >= CPL_REGION) ? -1 : row_of(axi_awaddr, axi_awid));
                aw_queue.push_back('{id: axi_awid, addr: axi_awaddr, len: axi_awlen});
                if (trace) $display("%0d AW id %0d addr %h len %0d", cycle, axi_awid, axi_awaddr, axi_awlen);
            end
            if (axi_wvalid && axi_wready) begin
                w_queue.push_back('{data: axi_wdata, strb: axi_wstrb, last: axi_wlast});
                if (w_counting && dut.u_axi.order_row) begin
                    if (w_beats == 0) w_first_cycle = cycle;
                    w_beats++;
                    w_busy_cycles = int'(cycle - w_first_cycle) + 1;
                end
            end
            axi_awready <= ($urandom_range(0, 99) < aw_ready_pct);
            axi_wready  <= ($urandom_range(0, 99) < w_ready_pct);
            slave_commit();

            // B, random order between IDs
            if (axi_bvalid && axi_bready) begin
                if (trace) $display("%0d B id %0d resp %0d", cycle, axi_bid, axi_bresp);
                if (first_b_cycle[axi_bid[QUEUE_W-1:0]] == 0) first_b_cycle[axi_bid[QUEUE_W-1:0]] = cycle;
                begin
                    int owner;
                    int row;
                    owner = aw_owner[axi_bid[QUEUE_W-1:0]].pop_front();
                    if (owner >= 0) jobs[owner].open_writes--;
                    row = aw_row[axi_bid[QUEUE_W-1:0]].pop_front();
                    if (row >= 0) urows[row].answered++;
                end
                axi_bvalid <= 1'b0;
            end
            if (!axi_bvalid || axi_bready) begin
                int ready_ids[$];
                ready_ids.delete();
                for (int q = 0; q < NUM_QUEUES; q++) begin
                    if (b_queue[q].size() > 0 && b_queue[q][0].due <= cycle) ready_ids.push_back(q);
                end
                if (ready_ids.size() > 0 && $urandom_range(0, 3) != 0) begin
                    int q;
                    b_t b;
                    q = ready_ids[$urandom_range(0, ready_ids.size() - 1)];
                    b = b_queue[q].pop_front();
                    axi_bvalid <= 1'b1;
                    if (trace) $display("%0d present B id %0d left %0d", cycle, q, b_queue[q].size());
                    axi_bid    <= q[AXI_ID_W-1:0];
                    axi_bresp  <= b.resp[1:0];
                end
            end

            if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
            if (cycle - last_progress > STALL_CYCLES) begin
                dump_state();
                $fatal(1, "watchdog: no progress for %0d cycles", STALL_CYCLES);
            end
        end
    end

    // emp_rob as seen by the writer: at most one bag start per cycle, and only
    // for a domain whose room bit is set in that same cycle, so the registered
    // room bit lags the pulses by the full two cycles.
    bit [NUM_DOMAINS-1:0] room_before;

    // With late_pulse set we follow emp_rob's own timing instead: the bit is
    // seen at the pick, the pulse goes out in the next cycle, and a domain
    // sits out the cycle after its pick.
    bit  late_pulse;
    int  late_job;
    int  late_domain;
    int  pulses_after_fall;

    always @(negedge clk) begin
        rob_bag_valid = 1'b0;
        if (rst_n) begin
            int ahead [0:NUM_DOMAINS-1];
            int candidates[$];
            int j;
            int d;
            int last_pick;

            // Room history
            red_stall_run = (red_out_valid && !wr_out_ready) ? red_stall_run + 1 : 0;
            if (red_stall_run > red_stall_max) red_stall_max = red_stall_run;
            for (int dom = 0; dom < NUM_DOMAINS; dom++) begin
                room_low_run[dom] = wr_d_room[dom] ? 0 : room_low_run[dom] + 1;
                if (room_low_run[dom] > room_low_max[dom]) room_low_max[dom] = room_low_run[dom];
                if (!wr_d_room[dom]) room_fell[dom] = 1'b1;
                if (room_before[dom] && !wr_d_room[dom]) begin
                    int late;
                    late = int'(recent_pulses[dom][0]) + int'(recent_pulses[dom][1]);
                    lag_pulses += late;
                    if (late == 2) full_lags++;
                end
            end
            room_before = wr_d_room;
            for (int dom = 0; dom < NUM_DOMAINS; dom++) recent_pulses[dom] = {recent_pulses[dom][0], 1'b0};

            // Pulse of the previous pick
            last_pick = -1;
            if (late_job >= 0) begin
                j = late_job;
                d = late_domain;
                rob_bag_valid  = 1'b1;
                rob_bag_domain = d[DOMAIN_W-1:0];
                rob_bag_jslot  = jobs[j].jslot[JSLOT_W-1:0];
                rob_bag_dim    = jobs[j].dim[DIM_W-1:0];
                jobs[j].released++;
                pulses++;
                recent_pulses[d][0] = 1'b1;
                if (!wr_d_room[d]) pulses_after_fall++;
                last_pick = d;
                late_job = -1;
            end

            candidates.delete();
            for (int dom = 0; dom < NUM_DOMAINS; dom++) ahead[dom] = released_ahead(dom);
            for (int k = 0; k < jobs.size(); k++) begin
                if (jobs[k].update || !jobs[k].captured || jobs[k].done || jobs[k].fault_sent || jobs[k].end_sent) continue;
                if (jobs[k].released >= release_limit(k)) continue;
                d = queue_domain[jobs[k].queue];
                if (late_pulse && d == last_pick) continue;
                if (wr_d_room[d] && ahead[d] < release_ahead) candidates.push_back(k);
            end
            if (candidates.size() > 0 && $urandom_range(0, 99) < bag_pulse_pct) begin
                j = candidates[$urandom_range(0, candidates.size() - 1)];
                d = queue_domain[jobs[j].queue];
                if (late_pulse) begin
                    late_job = j;
                    late_domain = d;
                end else begin
                    rob_bag_valid  = 1'b1;
                    rob_bag_domain = d[DOMAIN_W-1:0];
                    rob_bag_jslot  = jobs[j].jslot[JSLOT_W-1:0];
                    rob_bag_dim    = jobs[j].dim[DIM_W-1:0];
                    jobs[j].released++;
                    pulses++;
                    recent_pulses[d][0] = 1'b1;
                end
            end
        end else begin
            room_before = '0;
            late_job = -1;
            for (int dom = 0; dom < NUM_DOMAINS; dom++) recent_pulses[dom] = 2'b00;
        end
    end

    // emp_rob's row releases: the bit of the row's queue is seen at the pick
    // and the pulse goes out in the next cycle. A queue may be picked in
    // consecutive cycles, so two pulses can follow one look at the bit.
    int  urow_pick;
    int  uroom_low_run [0:NUM_QUEUES-1];
    int  uroom_low_max [0:NUM_QUEUES-1];

    always @(negedge clk) begin
        rob_urow_valid = 1'b0;
        if (rst_n) begin
            int candidates[$];
            candidates.delete();
            for (int q = 0; q < NUM_QUEUES; q++) begin
                uroom_low_run[q] = wr_q_uroom[q] ? 0 : uroom_low_run[q] + 1;
                if (uroom_low_run[q] > uroom_low_max[q]) uroom_low_max[q] = uroom_low_run[q];
            end
            if (urow_pick >= 0) begin
                int j;
                int r;
                int e;
                j = urow_pick;
                r = jobs[j].first_row + jobs[j].announced;
                e = $urandom_range(0, NUM_ENTS - 1);
                while (ent_row[e] >= 0) e = (e + 1) % NUM_ENTS;
                ent_row[e] = r;
                ents_free--;
                if (urows[r].ent >= 0) $fatal(1, "row %0d of job %0d announced twice (announced %0d, rows %0d)", r, j, jobs[j].announced, jobs[j].num_rows);
                urows[r].ent = e;
                rob_urow_valid = 1'b1;
                rob_urow_jslot = jobs[j].jslot[JSLOT_W-1:0];
                jobs[j].announced++;
                urow_pick = -1;
            end
            for (int k = 0; k < jobs.size(); k++) begin
                if (!jobs[k].update || !jobs[k].captured || jobs[k].done) continue;
                if (jobs[k].announced >= rows_written(k)) continue;
                if (jobs[k].announced - jobs[k].next_row >= urow_ahead) continue;
                if (wr_q_uroom[jobs[k].queue]) candidates.push_back(k);
            end
            if (candidates.size() > 0 && ents_free > 0 && $urandom_range(0, 99) < urow_pulse_pct) begin
                urow_pick = candidates[$urandom_range(0, candidates.size() - 1)];
            end
        end else begin
            urow_pick = -1;
        end
    end

    task automatic clear_room_stats();
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            room_fell[d] = 1'b0;
            room_low_run[d] = 0;
            room_low_max[d] = 0;
        end
        red_stall_run = 0;
        red_stall_max = 0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
            queue_done[q] = 0;
            first_b_cycle[q] = 0;
        end
        for (int q = 0; q < NUM_QUEUES; q++) begin
            uroom_low_run[q] = 0;
            uroom_low_max[q] = 0;
        end
        upd_stall_run = 0;
        upd_stall_max = 0;
        lag_pulses = 0;
        full_lags = 0;
        pulses = 0;
        pulses_after_fall = 0;
    endtask

    // Nothing is offered or accepted in reset
    int reset_age;

    always @(posedge clk) begin
        reset_age <= rst_n ? 0 : reset_age + 1;
    end

    always @(negedge clk) begin
        if (!rst_n && reset_age > 0) begin
            if (wr_out_ready || axi_awvalid || axi_wvalid || axi_bready || wr_cpl_valid || wr_d_room != '0 ||
                wr_upd_ready || wr_q_uroom != '0 || wr_ent_free_valid) begin
                $fatal(1, "handshake signal high in reset");
            end
        end
    end

    // ------------------------------------------------------------------
    // Phases

    task automatic set_knobs(int aw, int w, int bdelay, int red, int job);
        aw_ready_pct = aw;
        w_ready_pct = w;
        b_delay_max = bdelay;
        red_valid_pct = red;
        job_ready_pct = job;
    endtask

    task automatic wait_done(string name);
        int total;
        total = jobs.size();
        while (jobs_done < total) @(posedge clk);
        repeat (20) @(posedge clk);
        check_memory(name);
        if (dut.u_emp_wr_chk.ungated != '0) $fatal(1, "%s: a bag reached the writer that emp_rob never released", name);
        if (wr_d_room != '1) $fatal(1, "%s: room %b with every job done", name, wr_d_room);
        for (int q = 0; q < NUM_QUEUES; q++) begin
            if (dut.u_room.queue_load[q] != 0 || dut.u_room.queue_bags[q] != 0) begin
                $fatal(1, "%s: queue %0d keeps load %0d and %0d bags with every job done", name, q,
                       dut.u_room.queue_load[q], dut.u_room.queue_bags[q]);
            end
        end
        for (int r = 0; r < urows.size(); r++) begin
            if (urows[r].ent >= 0 && !urows[r].freed) $fatal(1, "%s: entry of row at %h never freed", name, urows[r].addr);
        end
        if (ents_free != NUM_ENTS) $fatal(1, "%s: %0d entries still held", name, NUM_ENTS - ents_free);
        if (dut.u_emp_wr_chk.rows_seen != dut.u_emp_wr_chk.rows_freed) $fatal(1, "%s: rows and frees differ", name);
        if (wr_q_uroom != '1) $fatal(1, "%s: row room %b with every job done", name, wr_q_uroom);
        for (int q = 0; q < NUM_QUEUES; q++) begin
            if (dut.u_uroom.queue_load[q] != 0) $fatal(1, "%s: queue %0d keeps row load %0d", name, q, dut.u_uroom.queue_load[q]);
        end
        $display("phase %s: %0d jobs, %0d cycles so far", name, total, cycle);
    endtask

    task automatic check_memory(string name);
        foreach (exp_mem[addr]) begin
            if (unspec.exists(addr)) continue;
            if (!mem.exists(addr)) $fatal(1, "%s: byte %h never written", name, addr);
            if (mem[addr] != exp_mem[addr]) $fatal(1, "%s: byte %h is %h, expected %h", name, addr, mem[addr], exp_mem[addr]);
        end
        foreach (mem[addr]) begin
            if (!exp_mem.exists(addr)) $fatal(1, "%s: stray write to %h", name, addr);
        end
    endtask

    task automatic do_reset(int cycles);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (cycles) @(negedge clk);
        clear_model();
    endtask

    task automatic release_reset();
        @(negedge clk);
        rst_n = 1'b1;
    endtask

    int update_pct;

    // An update job of random rows, with write errors on its rows or record
    function automatic int random_update_job(int queue, int error_pct, int fault_pct);
        longint unsigned addrs[$];
        int count;
        int fmt;
        int fault_pos;
        int j;
        count = $urandom_range(1, 12);
        fmt = $urandom_range(0, 2);
        row_addresses(count, -1, fmt, 1'b1, $urandom_range(0, 2) == 0, addrs);
        fault_pos = ($urandom_range(0, 99) < fault_pct) ? $urandom_range(0, count) : -1;
        j = add_update_job(queue, addrs, 0, fmt, $urandom_range(0, 1), fault_pos);
        if ($urandom_range(0, 99) < error_pct) begin
            int r;
            r = jobs[j].first_row + $urandom_range(0, count - 1);
            if ($urandom_range(0, 3) == 0) add_error(jobs[j].cpl_addr & ~64'h3F, 64, $urandom_range(2, 3));
            else add_error((urows[r].addr + 4 * $urandom_range(0, (row_stop(r) - urows[r].addr) / 4 - 1)) & ~64'h3F, 64,
                           $urandom_range(2, 3));
        end
        return j;
    endfunction

    task automatic random_jobs(int count, int error_pct, int fault_pct);
        for (int n = 0; n < count; n++) begin
            int dim;
            int bags;
            int fault_bag;
            int j;
            if ($urandom_range(0, 99) < update_pct) begin
                void'(random_update_job($urandom_range(0, NUM_QUEUES - 1), error_pct, fault_pct));
                continue;
            end
            dim = random_dim();
            bags = (dim >= 256) ? $urandom_range(1, 6) : $urandom_range(1, 12);
            fault_bag = ($urandom_range(0, 99) < fault_pct) ? $urandom_range(0, bags - 1) : -1;
            j = add_job($urandom_range(0, NUM_QUEUES - 1), dim, bags, $urandom_range(0, 255),
                        $urandom_range(0, 1), fault_bag);
            if ($urandom_range(0, 99) < error_pct) begin
                if ($urandom_range(0, 3) == 0) begin
                    add_error(jobs[j].cpl_addr & ~64'h3F, 64, $urandom_range(2, 3));
                end else if (bags_written(j) > 0) begin
                    longint unsigned span;
                    span = longint'(bags_written(j)) * dim * out_bytes(j);
                    add_error((jobs[j].out_addr + ({$urandom} % span)) & ~64'h3F, 64, $urandom_range(2, 3));
                end
            end
        end
    endtask

    initial begin
        int seed;
        int j;
        longint unsigned fast_done_cycle;
        longint unsigned addresses[$];
        if (!$value$plusargs("seed=%d", seed)) seed = 1;
        trace = $test$plusargs("trace");
        void'($urandom(seed));
        rst_n = 1'b0;
        cycle = 0;
        last_progress = 0;
        job_serial = 0;
        region_next = 48'h0100_0000;
        pick_newest = 0;
        pick_alternate = 0;
        first_cycle_job = 0;
        late_pulse = 0;
        late_job = -1;
        alternate_last = -1;
        urow_pick = -1;
        upd_job = -1;
        update_pct = 0;
        w_counting = 1'b0;
        upd_valid_pct = 90;
        urow_ahead = 6;
        urow_pulse_pct = 70;
        dfetch_job_update = 1'b0;
        upd_out_valid = 1'b0;
        rob_urow_valid = 1'b0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
            queue_seq[q] = 0;
            queue_domain[q] = q % NUM_DOMAINS;
            b_delay_fixed[q] = -1;
        end
        bag_pulse_pct = 80;
        release_ahead = 6;
        clear_model();
        clear_room_stats();
        set_knobs(100, 100, 0, 100, 100);
        repeat (4) @(negedge clk);
        release_reset();

        // Every 16-byte offset, both formats, a spread of dimensions
        set_knobs(70, 70, 20, 80, 60);
        for (int offset = 0; offset < 4; offset++) begin
            for (int bf = 0; bf < 2; bf++) begin
                void'(add_job(offset, 8, 1, offset, bf, -1));
                void'(add_job(offset + 4, 8, 9, offset, bf, -1));
                void'(add_job(offset + 8, 24, 5, offset, bf, -1));
                void'(add_job(offset + 12, 128, 3, offset + 4, bf, -1));
            end
        end
        wait_done("offsets");

        // Long rows across 4 KB pages, one at a time
        set_knobs(50, 50, 40, 100, 100);
        void'(add_job(0, 512, 6, 253, 0, -1));
        void'(add_job(1, 512, 5, 255, 1, -1));
        void'(add_job(2, 504, 3, 1, 0, -1));
        wait_done("pages");

        // Two queues interleaved bag by bag
        set_knobs(80, 80, 10, 100, 100);
        pick_alternate = 1;
        void'(add_job(3, 8, 12, 1, 1, -1));
        void'(add_job(9, 24, 12, 2, 0, -1));
        wait_done("interleave");
        pick_alternate = 0;

        // FAULT in mid-job, and a job with no vector at all
        set_knobs(70, 70, 20, 70, 100);
        void'(add_job(4, 8, 6, 1, 1, 3));
        void'(add_job(5, 24, 4, 3, 0, 2));
        void'(add_job(6, 64, 3, 0, 1, 0));
        void'(add_job(7, 8, 1, 2, 0, 0));
        wait_done("faults");

        // Every job of one queue is cut by a FAULT or an abort after its
        // faulting bag was released, so each leaves a bag bound to give back.
        // Without the refund the room would stay low after a few jobs.
        set_knobs(80, 80, 20, 80, 100);
        clear_room_stats();
        for (int n = 0; n < 24; n++) begin
            int bags;
            bags = $urandom_range(1, 5);
            j = add_job(6, ($urandom_range(0, 1) == 0) ? 512 : 8 * $urandom_range(1, 63), bags,
                        $urandom_range(0, 255), $urandom_range(0, 1), $urandom_range(0, bags - 1));
            jobs[j].fault_cuts = 1'b1;
            if (n % 2 == 1) jobs[j].fault_code = CODE_ABORTED;
        end
        wait_done("cut bags");

        // Ring order: the second job of a queue is done long before the first
        set_knobs(30, 30, 200, 100, 100);
        pick_newest = 1;
        void'(add_job(10, 512, 4, 0, 0, -1));
        void'(add_job(10, 8, 1, 0, 1, 0));
        void'(add_job(10, 16, 2, 1, 1, -1));
        void'(add_job(11, 128, 2, 0, 0, -1));
        void'(add_job(11, 8, 1, 0, 0, 0));
        wait_done("ring order");
        pick_newest = 0;

        // Write errors: data, record, and a FAULT after a write error
        set_knobs(70, 70, 30, 90, 100);
        j = add_job(12, 128, 4, 1, 0, -1);
        add_error(jobs[j].out_addr + 64 * 9, 64, 2);
        j = add_job(13, 64, 8, 2, 1, -1);
        add_error(jobs[j].out_addr + 64 * 3, 128, 3);
        j = add_job(14, 32, 2, 0, 0, -1);
        add_error(jobs[j].cpl_addr & ~64'h3F, 64, 2);
        j = add_job(15, 64, 6, 0, 0, 4);
        add_error(jobs[j].out_addr, 64, 2);
        wait_done("write errors");

        // Random traffic
        set_knobs(60, 60, 80, 85, 70);
        random_jobs(300, 10, 20);
        wait_done("random");

        // Update rows in each format, full of rounding edge cases
        set_knobs(80, 80, 30, 90, 100);
        for (int fmt = 0; fmt < 3; fmt++) begin
            for (int n = 0; n < 3; n++) begin
                row_addresses(8, -1, fmt, 1'b1, 1'b0, addresses);
                void'(add_update_job(n * 3 + fmt, addresses, 0, fmt, n == 1, -1));
            end
        end
        wait_done("update formats");

        // Every word offset in a line, with and without the state word
        set_knobs(70, 70, 20, 90, 100);
        for (int fmt = 0; fmt < 3; fmt++) begin
            for (int state = 0; state < 2; state++) begin
                for (int dim_pick = 0; dim_pick < 3; dim_pick++) begin
                    row_addresses(16, 40, fmt, 1'b1, 1'b0, addresses);
                    foreach (addresses[a]) addresses[a] = (addresses[a] & ~64'h3F) + 4 * a;
                    void'(add_update_job(fmt * 4 + state * 2 + dim_pick % 2, addresses, (dim_pick == 0) ? 8 :
                                         (dim_pick == 1) ? 24 : 40, fmt, state, -1));
                end
            end
        end
        wait_done("update offsets");

        // Rows across 4 KB pages: two bursts each, the largest row 33 beats
        set_knobs(60, 60, 40, 90, 100);
        for (int fmt = 0; fmt < 3; fmt++) begin
            for (int dim_pick = 0; dim_pick < 4; dim_pick++) begin
                int dim;
                dim = (dim_pick == 0) ? 512 : (dim_pick == 1) ? 128 : (dim_pick == 2) ? 40 : 8;
                row_addresses(6, dim, fmt, 1'b1, 1'b1, addresses);
                void'(add_update_job(fmt * 4 + dim_pick, addresses, dim, fmt, dim_pick % 2 == 0, -1));
            end
        end
        wait_done("update pages");

        // Write errors. Rows 5, 9 and 3 are written, row 9 fails, then the
        // read of the fourth row faults: the fault is reported with WERR.
        set_knobs(70, 70, 30, 90, 100);
        row_addresses(4, 64, FMT_FP32, 1'b1, 1'b0, addresses);
        j = add_update_job(2, addresses, 64, FMT_FP32, 1'b0, 3);
        jobs[j].fault_code = CODE_ROW_READ;
        add_error(urows[jobs[j].first_row + 1].addr & ~64'h3F, 64, 2);
        // A failed row and no fault: WRITE_ERR with the burst address
        row_addresses(5, 24, FMT_BF16, 1'b1, 1'b0, addresses);
        j = add_update_job(3, addresses, 24, FMT_BF16, 1'b1, -1);
        add_error(urows[jobs[j].first_row + 2].addr & ~64'h3F, 64, 3);
        // The second burst of a row split at 4 KB fails
        row_addresses(3, 128, FMT_FP16, 1'b1, 1'b1, addresses);
        j = add_update_job(4, addresses, 128, FMT_FP16, 1'b1, -1);
        add_error((row_stop(jobs[j].first_row + 1) - 1) & ~64'h3F, 64, 2);
        // Only a row past the fault would fail, and it is never written
        row_addresses(4, 16, FMT_FP32, 1'b1, 1'b0, addresses);
        j = add_update_job(5, addresses, 16, FMT_FP32, 1'b1, 2);
        add_error(urows[jobs[j].first_row + 3].addr & ~64'h3F, 64, 2);
        // The record of an update job fails
        row_addresses(2, 16, FMT_FP32, 1'b1, 1'b0, addresses);
        j = add_update_job(6, addresses, 16, FMT_FP32, 1'b0, -1);
        add_error(jobs[j].cpl_addr & ~64'h3F, 64, 2);
        // A job that faults before its first row
        row_addresses(2, 16, FMT_BF16, 1'b1, 1'b0, addresses);
        void'(add_update_job(7, addresses, 16, FMT_BF16, 1'b0, 0));
        wait_done("update errors");

        // Gather and update jobs of one queue complete in ring order, while
        // responses of the other queues come back in any order
        set_knobs(50, 50, 200, 90, 100);
        pick_newest = 1;
        for (int n = 0; n < 6; n++) begin
            if (n % 2 == 0) void'(add_job(10, 128, 3, 1, n % 4 == 0, -1));
            else void'(random_update_job(10, 0, 30));
            void'(random_update_job(11, 0, 0));
        end
        wait_done("update ring order");
        pick_newest = 0;

        // FP32 rows stream at a W beat per cycle, line aligned or not
        set_knobs(100, 100, 4, 0, 100);
        upd_valid_pct = 100;
        urow_pulse_pct = 100;
        urow_ahead = 8;
        w_busy_cycles = 0;
        w_beats = 0;
        w_counting = 1'b1;
        for (int n = 0; n < 2; n++) begin
            row_addresses(24, 128, FMT_FP32, 1'b1, 1'b0, addresses);
            if (n == 0) foreach (addresses[a]) addresses[a] = addresses[a] & ~64'h3F;
            void'(add_update_job(1, addresses, 128, FMT_FP32, 1'b0, -1));
        end
        wait_done("update stream");
        w_counting = 1'b0;
        $display("update stream: %0d W beats in %0d cycles from the first to the last", w_beats, w_busy_cycles);
        if (w_beats * 100 < w_busy_cycles * 95) $fatal(1, "update stream: W idle in more than 5%% of the cycles");
        upd_valid_pct = 90;
        urow_pulse_pct = 70;
        urow_ahead = 6;

        // One queue's rows answer after 2,000 cycles. Its row room falls and
        // holds its rows back in emp_rob, and the other queue's gathers and
        // rows go on at once.
        set_knobs(90, 90, 6, 70, 100);
        upd_valid_pct = 100;
        urow_pulse_pct = 100;
        urow_ahead = 64;
        b_delay_fixed[SLOW_QUEUE] = 2000;
        first_b_cycle[SLOW_QUEUE] = 0;
        queue_done[FAST_QUEUE] = 0;
        clear_room_stats();
        for (int n = 0; n < 4; n++) begin
            row_addresses(40, 8, FMT_FP32, 1'b1, 1'b0, addresses);
            void'(add_update_job(SLOW_QUEUE, addresses, 8 * $urandom_range(1, 2), FMT_FP32, n % 2, -1));
        end
        for (int n = 0; n < FAST_JOBS; n++) begin
            if (n % 2 == 0) begin
                void'(add_job(FAST_QUEUE, 8 * $urandom_range(1, 4), 12, $urandom_range(0, 3), $urandom_range(0, 1), -1));
            end else begin
                row_addresses(12, 16, FMT_FP32, 1'b1, 1'b0, addresses);
                void'(add_update_job(FAST_QUEUE, addresses, 16, $urandom_range(0, 2), 1'b1, -1));
            end
        end
        while (queue_done[FAST_QUEUE] < FAST_JOBS) @(posedge clk);
        fast_done_cycle = cycle;
        if (first_b_cycle[SLOW_QUEUE] != 0) begin
            $fatal(1, "slow rows: fast queue done at %0d, after the first slow response at %0d", cycle,
                   first_b_cycle[SLOW_QUEUE]);
        end
        wait (first_b_cycle[SLOW_QUEUE] != 0);
        $display("slow rows: %0d fast jobs done by cycle %0d, first slow response at %0d", FAST_JOBS, fast_done_cycle,
                 first_b_cycle[SLOW_QUEUE]);
        wait_done("slow rows");
        $display("slow rows: row room low for up to %0d cycles in the slow queue, upd_out stalled up to %0d",
                 uroom_low_max[SLOW_QUEUE], upd_stall_max);
        if (uroom_low_max[SLOW_QUEUE] < SLOW_ROOM_LOW) $fatal(1, "slow rows: the slow queue's row room was never held low");
        for (int q = 0; q < NUM_QUEUES; q++) begin
            if (q != SLOW_QUEUE && uroom_low_max[q] > FAST_ROOM_LOW) begin
                $fatal(1, "slow rows: row room of queue %0d low for %0d cycles", q, uroom_low_max[q]);
            end
        end
        if (upd_stall_max > FAST_ROOM_LOW) $fatal(1, "slow rows: upd_out waited %0d cycles", upd_stall_max);
        if (red_stall_max > FAST_ROOM_LOW) $fatal(1, "slow rows: red_out waited %0d cycles", red_stall_max);
        b_delay_fixed[SLOW_QUEUE] = -1;
        upd_valid_pct = 90;
        urow_pulse_pct = 70;
        urow_ahead = 6;

        // Random gathers and updates together
        set_knobs(60, 60, 80, 85, 70);
        update_pct = 40;
        random_jobs(200, 10, 20);
        wait_done("update random");

        // One queue answers after 2,000 cycles while a queue of another domain
        // writes short bags. The fast queue must finish every job before the
        // slow one sees its first response, and only the slow domain loses room.
        set_knobs(90, 90, 6, 70, 100);
        bag_pulse_pct = 100;
        release_ahead = 4;
        b_delay_fixed[SLOW_QUEUE] = 2000;
        clear_room_stats();
        for (int n = 0; n < 4; n++) void'(add_job(SLOW_QUEUE, 512, 8, n, 0, -1));
        for (int n = 0; n < FAST_JOBS; n++) begin
            void'(add_job(FAST_QUEUE, 8 * $urandom_range(1, 4), 12, $urandom_range(0, 3), $urandom_range(0, 1), -1));
        end
        while (queue_done[FAST_QUEUE] < FAST_JOBS) @(posedge clk);
        fast_done_cycle = cycle;
        if (first_b_cycle[SLOW_QUEUE] != 0) begin
            $fatal(1, "slow responses: fast queue done at %0d, after the first slow response at %0d", cycle,
                   first_b_cycle[SLOW_QUEUE]);
        end
        wait (first_b_cycle[SLOW_QUEUE] != 0);
        $display("slow responses: %0d fast jobs done by cycle %0d, first slow response at %0d", FAST_JOBS,
                 fast_done_cycle, first_b_cycle[SLOW_QUEUE]);
        wait_done("slow responses");
        $display("slow responses: room low for up to %0d cycles in the slow domain, %0d in the fast one, red_out stalled up to %0d",
                 room_low_max[queue_domain[SLOW_QUEUE]], room_low_max[queue_domain[FAST_QUEUE]], red_stall_max);
        if (room_low_max[queue_domain[SLOW_QUEUE]] < SLOW_ROOM_LOW) begin
            $fatal(1, "slow responses: the slow domain's room was never held low");
        end
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (d != queue_domain[SLOW_QUEUE] && room_low_max[d] > FAST_ROOM_LOW) begin
                $fatal(1, "slow responses: room of domain %0d low for %0d cycles", d, room_low_max[d]);
            end
        end
        if (red_stall_max > FAST_ROOM_LOW) $fatal(1, "slow responses: red_out waited %0d cycles", red_stall_max);
        b_delay_fixed[SLOW_QUEUE] = -1;

        // A bag start every cycle into one domain with long bags and slow
        // responses, so the room bit falls with two pulses still in flight
        set_knobs(90, 90, 400, 100, 100);
        release_ahead = 64;
        clear_room_stats();
        for (int n = 0; n < 24; n++) begin
            void'(add_job((n % 2 == 0) ? 5 : 13, ($urandom_range(0, 1) == 0) ? 512 : 8 * $urandom_range(35, 64), $urandom_range(4, 8),
                          $urandom_range(0, 255), $urandom_range(0, 1), ($urandom_range(0, 4) == 0) ? $urandom_range(0, 3) : -1));
        end
        wait_done("lag");
        $display("lag: %0d pulses, %0d in the two cycles before a fall, %0d falls after two", pulses, lag_pulses, full_lags);
        if (full_lags == 0) $fatal(1, "lag: the room bit never fell after two back-to-back bag starts");

        // The same with emp_rob's timing, where a pulse can follow the fall
        late_pulse = 1'b1;
        clear_room_stats();
        for (int n = 0; n < 24; n++) begin
            void'(add_job((n % 2 == 0) ? 5 : 13, ($urandom_range(0, 1) == 0) ? 512 : 8 * $urandom_range(35, 64), $urandom_range(4, 8),
                          $urandom_range(0, 255), $urandom_range(0, 1), ($urandom_range(0, 4) == 0) ? $urandom_range(0, 3) : -1));
        end
        wait_done("late lag");
        late_pulse = 1'b0;
        $display("late lag: %0d pulses, %0d of them after the room bit fell", pulses, pulses_after_fall);
        if (pulses_after_fall == 0) $fatal(1, "late lag: no pulse followed a fall of the room bit");

        // Queues move to other domains
        set_knobs(60, 60, 80, 85, 70);
        bag_pulse_pct = 80;
        release_ahead = 6;
        for (int q = 0; q < NUM_QUEUES; q++) queue_domain[q] = (q * 5 + 3) % NUM_DOMAINS;
        random_jobs(80, 10, 20);
        wait_done("remap");

        // Heavy backpressure
        set_knobs(15, 20, 300, 95, 50);
        update_pct = 25;
        random_jobs(80, 5, 10);
        wait_done("backpressure");

        // Reset in the middle of traffic, then a job in the first cycle after
        set_knobs(60, 60, 80, 85, 70);
        random_jobs(120, 10, 20);
        repeat (3000) @(posedge clk);
        do_reset(5);
        random_jobs(100, 10, 20);
        first_cycle_job = 1;
        release_reset();
        @(posedge clk);
        first_cycle_job = 0;
        wait_done("after reset");

        $display("TEST PASSED");
        $finish;
    end

endmodule
