// Unit testbench for emp_idx: jobs in, array reads answered by a reordering
// memory model, row streams checked against a model of the specification.
`timescale 1ns / 1ps
module tb_idx;

`include "emp_defs.vh"

    localparam int unsigned SEED = 32'h1d3a_5eed;
    localparam longint WATCHDOG_CYCLES = 3_000_000;
    localparam longint unsigned ADDR_MASK = (64'd1 << ADDR_W) - 1;
    localparam int unsigned FP32_ONE = 32'h3F80_0000;

    // Clock, reset, watchdog
    logic clk = 1'b0;
    logic rst_n = 1'b1;
    longint cycle = 0;
    always #5 clk = ~clk;
    always @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end

    // DUT ports
    logic                              dfetch_job_valid;
    logic                              idx_job_ready;
    logic [JSLOT_W-1:0]                dfetch_job_jslot;
    logic [DOMAIN_W-1:0]               dfetch_job_domain;
    logic [SLOT_W-1:0]                 dfetch_job_slot;
    logic                              dfetch_job_cacheable;
    logic [CODE_W-1:0]                 dfetch_job_code;
    logic [DETAIL_W-1:0]               dfetch_job_detail;
    logic [ADDR_W-1:0]                 dfetch_job_row_base;
    logic [ROWS_W-1:0]                 dfetch_job_rows;
    logic [STRIDE_W-1:0]               dfetch_job_stride;
    logic [DIM_W-1:0]                  dfetch_job_dim;
    logic [FMT_W-1:0]                  dfetch_job_fmt;
    logic [MODE_W-1:0]                 dfetch_job_mode;
    logic                              dfetch_job_idx64;
    logic                              dfetch_job_off64;
    logic                              dfetch_job_oob_fault;
    logic [COUNT_W-1:0]                dfetch_job_num_bags;
    logic [COUNT_W-1:0]                dfetch_job_num_indices;
    logic [ADDR_W-1:0]                 dfetch_job_index_addr;
    logic [ADDR_W-1:0]                 dfetch_job_offset_addr;
    logic [ADDR_W-1:0]                 dfetch_job_weight_addr;
    logic [NUM_QUEUES-1:0]             abort_q_stop;
    logic                              rob_stop_valid;
    logic [JSLOT_W-1:0]                rob_stop_jslot;
    logic [NUM_DOMAINS-1:0]            sched_idx_room;
    logic                              idx_rd_valid;
    logic                              sched_idx_rd_ready;
    logic [QUEUE_W-1:0]                idx_rd_queue;
    logic [DOMAIN_W-1:0]               idx_rd_domain;
    logic [ADDR_W-1:0]                 idx_rd_addr;
    logic [CTL_BEATS_W-1:0]            idx_rd_beats;
    logic [STAGE_ID_W-1:0]             idx_rd_sline;
    logic [LINE_BITS-1:0]              rdq_r_data;
    logic                              rdq_r_err;
    logic                              rdq_stage_valid;
    logic [STAGE_ID_W-1:0]             rdq_stage_line;
    logic [NUM_QUEUES-1:0]             idx_row_valid;
    logic [NUM_QUEUES*RM_W-1:0]        idx_row_meta;
    logic [NUM_QUEUES*ADDR_W-1:0]      idx_row_addr;
    logic [NUM_QUEUES*ROW_LINES_W-1:0] idx_row_split;
    logic [NUM_QUEUES-1:0]             sched_row_pop;
    logic                              dfetch_job_update;
    logic                              dfetch_job_adagrad;
    logic [ADDR_W-1:0]                 dfetch_job_out_addr;

    emp_idx dut (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .dfetch_job_valid      (dfetch_job_valid),
        .idx_job_ready         (idx_job_ready),
        .dfetch_job_jslot      (dfetch_job_jslot),
        .dfetch_job_domain     (dfetch_job_domain),
        .dfetch_job_slot       (dfetch_job_slot),
        .dfetch_job_cacheable  (dfetch_job_cacheable),
        .dfetch_job_code       (dfetch_job_code),
        .dfetch_job_detail     (dfetch_job_detail),
        .dfetch_job_row_base   (dfetch_job_row_base),
        .dfetch_job_rows       (dfetch_job_rows),
        .dfetch_job_stride     (dfetch_job_stride),
        .dfetch_job_dim        (dfetch_job_dim),
        .dfetch_job_fmt        (dfetch_job_fmt),
        .dfetch_job_mode       (dfetch_job_mode),
        .dfetch_job_idx64      (dfetch_job_idx64),
        .dfetch_job_off64      (dfetch_job_off64),
        .dfetch_job_oob_fault  (dfetch_job_oob_fault),
        .dfetch_job_num_bags   (dfetch_job_num_bags),
        .dfetch_job_num_indices(dfetch_job_num_indices),
        .dfetch_job_index_addr (dfetch_job_index_addr),
        .dfetch_job_offset_addr(dfetch_job_offset_addr),
        .dfetch_job_weight_addr(dfetch_job_weight_addr),
        .abort_q_stop          (abort_q_stop),
        .rob_stop_valid        (rob_stop_valid),
        .rob_stop_jslot        (rob_stop_jslot),
        .sched_idx_room        (sched_idx_room),
        .idx_rd_valid          (idx_rd_valid),
        .sched_idx_rd_ready    (sched_idx_rd_ready),
        .idx_rd_queue          (idx_rd_queue),
        .idx_rd_domain         (idx_rd_domain),
        .idx_rd_addr           (idx_rd_addr),
        .idx_rd_beats          (idx_rd_beats),
        .idx_rd_sline          (idx_rd_sline),
        .rdq_r_data            (rdq_r_data),
        .rdq_r_err             (rdq_r_err),
        .rdq_stage_valid       (rdq_stage_valid),
        .rdq_stage_line        (rdq_stage_line),
        .idx_row_valid         (idx_row_valid),
        .idx_row_meta          (idx_row_meta),
        .idx_row_addr          (idx_row_addr),
        .idx_row_split         (idx_row_split),
        .sched_row_pop         (sched_row_pop),
        .dfetch_job_update     (dfetch_job_update),
        .dfetch_job_adagrad    (dfetch_job_adagrad),
        .dfetch_job_out_addr   (dfetch_job_out_addr)
    );

    // Stop events inside emp_idx_out, counted to show that the abort cases
    // reach them
    logic [NUM_QUEUES-1:0] out_drop;
    logic [NUM_QUEUES-1:0] out_convert;

    for (genvar gq = 0; gq < NUM_QUEUES; gq++) begin : g_out_events
        assign out_drop[gq]    = dut.u_out.g_rowq[gq].drop;
        assign out_convert[gq] = dut.u_out.g_rowq[gq].convert;
    end

    // ------------------------------------------------------------------
    // Memory model: 64-byte lines, a per-line error map
    bit [LINE_BITS-1:0] mem[longint unsigned];
    bit                 line_err[longint unsigned];
    longint unsigned    alloc_ptr = 64'h0000_0010_0000_0000;

    function automatic bit [7:0] rd8(longint unsigned a);
        longint unsigned line = a >> 6;
        if (!mem.exists(line)) return 8'h00;
        return mem[line][(a & 63)*8+:8];
    endfunction

    function automatic void wr8(longint unsigned a, bit [7:0] v);
        longint unsigned line = a >> 6;
        if (!mem.exists(line)) mem[line] = '0;
        mem[line][(a & 63)*8+:8] = v;
    endfunction

    function automatic longint unsigned rdn(longint unsigned a, int n);
        longint unsigned v = 0;
        for (int k = n - 1; k >= 0; k--) v = (v << 8) | longint'(rd8(a + k));
        return v;
    endfunction

    function automatic void wrn(longint unsigned a, longint unsigned v, int n);
        for (int k = 0; k < n; k++) wr8(a + k, 8'(v >> (8 * k)));
    endfunction

    function automatic bit is_err(longint unsigned a);
        return line_err.exists(a >> 6);
    endfunction

    // Fresh lines for every array, starting at a random aligned offset
    function automatic longint unsigned alloc(int bytes, int align);
        longint unsigned a;
        alloc_ptr = (alloc_ptr + 64 + 63) & ~64'd63;
        a = alloc_ptr + longint'(($urandom % 16) * align) % 64;
        alloc_ptr = a + bytes;
        return a;
    endfunction

    // ------------------------------------------------------------------
    // Items and jobs
    typedef struct {
        int              kind;
        longint unsigned bag;
        longint unsigned len;
        int              part;
        bit              first;
        bit              last;
        int unsigned     weight;
        int              code;
        longint unsigned detail;
        longint unsigned addr;
        int              nlines;
        int              split;
        int              fmt;
    } item_t;

    class job_c;
        int              q;
        int              jslot;
        int              domain;
        int              code;
        longint unsigned detail;
        int              slot;
        bit              cacheable;
        longint unsigned row_base;
        int unsigned     rows;
        int unsigned     stride;
        int              dim;
        int              fmt;
        int              mode;
        bit              idx64;
        bit              off64;
        bit              oob;
        int unsigned     nb;
        int unsigned     ni;
        longint unsigned ia;
        longint unsigned oa;
        longint unsigned wa;
        bit              update;
        bit              adagrad;
        longint unsigned ga;
        item_t           exp[$];
        int              pos;
        int              cur_bag;
        bit              abort_cut;
        bit              stop_cut;
        bit              fault_seen;
        bit              aborted;
        longint unsigned cut_entry;
        longint          first_read = -1;
        longint          first_pop = -1;
        longint          end_pop = -1;
    endclass

    function automatic item_t mk(int kind, longint unsigned bag);
        item_t it;
        it.kind = kind;
        it.bag = bag;
        it.len = 0;
        it.part = 0;
        it.first = 0;
        it.last = 0;
        it.weight = FP32_ONE;
        it.code = 0;
        it.detail = 0;
        it.addr = 0;
        it.nlines = 0;
        it.split = 0;
        it.fmt = -1;
        return it;
    endfunction

    // Line count and first burst of a read of the given bytes
    function automatic item_t shape(item_t it, longint unsigned a, int bytes);
        int ofs = int'(a % 64);
        int to_page = 64 - int'((a % 4096) / 64);
        it.addr = a;
        it.detail = a;
        it.nlines = (ofs + bytes + 63) / 64;
        it.split = (to_page < it.nlines) ? to_page : it.nlines;
        return it;
    endfunction

    // RN(1/len) for len >= 1 by integer division: the quotient of 2^(e+24)
    // by len has 24 significant bits when 2^e < len < 2^(e+1), and the
    // remainder decides the rounding (a tie cannot occur)
    function automatic int unsigned recip_bits(longint unsigned len);
        int e = 0;
        longint unsigned num, quo, rem;
        while ((64'd1 << (e + 1)) <= len) e++;
        if (len == (64'd1 << e)) return (127 - e) << 23;
        num = 64'd1 << (e + 24);
        quo = num / len;
        rem = num % len;
        if (2 * rem > len) quo++;
        if (quo == (64'd1 << 24)) return (127 - e) << 23;
        return ((126 - e) << 23) | int'(quo - (64'd1 << 23));
    endfunction

    function automatic int row_bytes(int fmt, int dim);
        if (fmt == FMT_FP32) return 4 * dim;
        if (fmt == FMT_INT8) return dim + 8;
        return 2 * dim;
    endfunction

    // A job's fault ends its stream. In an update job both items carry the
    // stop point in the length field.
    function automatic void stop_at(job_c j, int code, longint unsigned bag, longint unsigned detail,
                                    longint unsigned entry);
        item_t it = mk(KIND_FAULT, bag);
        item_t e = mk(KIND_END, 0);
        it.code = code;
        it.detail = detail;
        if (j.update) begin
            it.len = entry;
            e.len = entry;
        end
        j.exp.push_back(it);
        j.exp.push_back(e);
    endfunction

    // Reference model of one job's row stream. An update job has no EMPTY, a
    // GRAD ahead of every other bag, UPD in place of ROW, and the index entry
    // of each item in its length field.
    function automatic void model(job_c j);
        int isz = j.idx64 ? 8 : 4;
        int osz = j.off64 ? 8 : 4;
        longint unsigned below = 0;
        item_t it;
        j.exp.delete();
        if (j.code != 0) begin
            stop_at(j, j.code, 0, j.detail, 0);
            return;
        end
        for (longint unsigned b = 0; b < j.nb; b++) begin
            longint unsigned alo = j.oa + b * osz;
            longint unsigned ahi = alo + osz;
            longint unsigned lo, hi;
            if (is_err(alo) || is_err(ahi)) begin
                stop_at(j, CODE_ARRAY_READ, b, (is_err(alo) ? alo : ahi) & ~64'd63, below);
                return;
            end
            lo = rdn(alo, osz);
            hi = rdn(ahi, osz);
            if (!j.off64) begin
                lo = longint'(int'(lo[31:0]));
                hi = longint'(int'(hi[31:0]));
            end
            if (lo > hi || hi > j.ni) begin
                stop_at(j, CODE_BAD_OFFSETS, b, b, below);
                return;
            end
            below = hi;
            if (lo == hi) begin
                if (j.update) continue;
                it = mk(KIND_EMPTY, b);
                it.first = 1;
                it.last = 1;
                j.exp.push_back(it);
                continue;
            end
            if (j.update) begin
                it = mk(KIND_GRAD, b);
                it.len = lo;
                it.fmt = FMT_FP32;
                it = shape(it, (j.ga + 4 * b * j.dim) & ADDR_MASK, 4 * j.dim);
                j.exp.push_back(it);
            end
            for (longint unsigned p = 0; p < hi - lo; p++) begin
                longint unsigned i = lo + p;
                longint unsigned ai = j.ia + i * isz;
                longint unsigned aw = j.wa + i * 4;
                longint unsigned v;
                bit oob;
                if (is_err(ai)) begin
                    stop_at(j, CODE_ARRAY_READ, b, ai & ~64'd63, i);
                    return;
                end
                v = rdn(ai, isz);
                if (!j.idx64) v = longint'(int'(v[31:0]));
                oob = (v >= longint'(j.rows));
                if (oob && j.oob) begin
                    stop_at(j, CODE_INDEX_OOB, b, v, i);
                    return;
                end
                if (j.mode == MODE_WSUM && is_err(aw)) begin
                    stop_at(j, CODE_ARRAY_READ, b, aw & ~64'd63, i);
                    return;
                end
                it = mk(oob ? KIND_ZERO : j.update ? KIND_UPD : KIND_ROW, b);
                it.len = j.update ? i : hi - lo;
                it.part = int'(p % 4);
                it.first = (p < 4);
                it.last = (p == hi - lo - 1);
                it.fmt = j.fmt;
                if (j.mode == MODE_WSUM) it.weight = int'(rdn(aw, 4));
                if (j.mode == MODE_MEAN) it.weight = recip_bits(hi - lo);
                if (!oob) it = shape(it, (j.row_base + v * j.stride) & ADDR_MASK,
                                     row_bytes(j.fmt, j.dim) + ((j.update && j.adagrad) ? 4 : 0));
                j.exp.push_back(it);
            end
        end
        it = mk(KIND_END, 0);
        if (j.update) it.len = below;
        j.exp.push_back(it);
    endfunction

    // ------------------------------------------------------------------
    // Job construction
    typedef enum int {IDX_RANDOM, IDX_AT_ROWS, IDX_NEG, IDX_HUGE} idx_kind_e;

    int oob_pct = 5;
    int err_pct = 10;
    int badoff_pct = 5;
    int malformed_pct = 5;
    int max_bags = 8;
    int max_len = 40;
    int upd_pct = 0;

    // Update job fields: no max pooling and no INT8, and a 16-byte aligned
    // gradient array
    function automatic void make_update(job_c j, bit adagrad);
        j.update = 1;
        j.adagrad = adagrad;
        if (j.mode == MODE_MAX) j.mode = $urandom % 3;
        if (j.fmt == FMT_INT8) j.fmt = $urandom % 3;
        j.ga = ((longint'($urandom) << 16) ^ longint'($urandom)) & 64'h0000_7FFF_FFFF_FFF0;
    endfunction

    function automatic job_c new_job(int q);
        job_c j = new();
        int isz, osz;
        int unsigned first, cur;
        int unsigned lens[$];
        j.q = q;
        j.domain = q % NUM_DOMAINS;
        j.code = 0;
        j.detail = 0;
        j.slot = $urandom % SLOTS_PER_DOMAIN;
        j.cacheable = $urandom % 2;
        j.row_base = (longint'($urandom) << 12) & 64'h0000_0FFF_FFFF_FFC0;
        j.rows = ($urandom % 4 == 0) ? 1 + $urandom % 64 : 1 + $urandom % (1 << 20);
        j.stride = 4 * (1 + $urandom % 1024);
        j.dim = 8 * (1 + $urandom % 64);
        j.fmt = $urandom % 4;
        j.mode = $urandom % 4;
        j.idx64 = $urandom % 2;
        j.off64 = $urandom % 2;
        j.oob = $urandom % 2;
        j.nb = 1 + $urandom % max_bags;
        first = ($urandom % 3 == 0) ? $urandom % 30 : 0;
        cur = first;
        for (int b = 0; b < int'(j.nb); b++) begin
            int r = $urandom % 100;
            int unsigned l = (r < 15) ? 0 : (r < 30) ? 1 : 2 + $urandom % (max_len - 1);
            lens.push_back(l);
        end
        j.ni = first;
        foreach (lens[b]) j.ni += lens[b];
        j.ni += $urandom % 5;
        isz = j.idx64 ? 8 : 4;
        osz = j.off64 ? 8 : 4;
        j.oa = alloc((j.nb + 1) * osz, osz);
        j.ia = alloc((j.ni + 1) * isz, isz);
        j.wa = alloc((j.ni + 1) * 4, 4);
        // Offsets
        cur = first;
        wrn(j.oa, cur, osz);
        for (int b = 0; b < int'(j.nb); b++) begin
            cur += lens[b];
            wrn(j.oa + (b + 1) * osz, cur, osz);
        end
        if ($urandom % 100 < badoff_pct) begin
            int b = $urandom % (j.nb + 1);
            int r = $urandom % 3;
            longint unsigned v = (r == 0) ? longint'(j.ni + 1 + $urandom % 4) :
                                 (r == 1) ? 64'hFFFF_FFFF_FFFF_FFFF : 0;
            if (r == 2 && b > 0) v = rdn(j.oa + (b - 1) * osz, osz) - 1;
            wrn(j.oa + b * osz, v, osz);
        end
        // Indices and weights
        for (int unsigned i = 0; i < j.ni + 1; i++) begin
            longint unsigned v;
            int r = $urandom % 100;
            if (r < oob_pct) begin
                case ($urandom % 3)
                    0: v = j.rows;
                    1: v = j.idx64 ? 64'hFFFF_FFFF_FFFF_FFF0 + $urandom % 16 : 64'hFFFF_FFF0 + $urandom % 16;
                    default: v = j.idx64 ? (longint'($urandom) << 32) | 64'h1 : longint'(j.rows) + $urandom % 100;
                endcase
            end else begin
                v = $urandom % j.rows;
            end
            wrn(j.ia + i * isz, v, isz);
            wrn(j.wa + i * 4, $urandom, 4);
        end
        // Array read errors on one line of one array
        if ($urandom % 100 < err_pct) begin
            case ($urandom % 3)
                0: line_err[(j.oa + ($urandom % (j.nb + 1)) * osz) >> 6] = 1;
                1: line_err[(j.ia + ($urandom % (j.ni + 1)) * isz) >> 6] = 1;
                default: line_err[(j.wa + ($urandom % (j.ni + 1)) * 4) >> 6] = 1;
            endcase
        end
        // No draw at all while updates are off, so the gather phases keep their stimulus
        if (upd_pct != 0) begin
            if ($urandom % 100 < upd_pct) make_update(j, $urandom % 2);
        end
        if ($urandom % 100 < malformed_pct) begin
            j.code = CODE_BAD_SLOT + $urandom % 5;
            j.detail = (longint'($urandom) << 6) & ADDR_MASK;
            j.ia = 0;
            j.oa = 0;
            j.wa = 0;
        end
        return j;
    endfunction

    // ------------------------------------------------------------------
    // Traffic state
    job_c        send_q[NUM_QUEUES][$];
    job_c        live[NUM_QUEUES][$];
    job_c        offer;
    bit          offering = 0;
    int          seq[NUM_QUEUES];
    bit          abort_lvl[NUM_QUEUES];

    typedef struct {
        int              q;
        int              sline;
        longint unsigned addr;
        int              beats;
        int              done;
        longint          ready_at;
    } read_t;
    read_t       reads[$];

    // Knobs
    // Scheduler model: a four-entry holding FIFO per domain, drained at
    // random unless the domain is blocked
    int room_drain_pct = 70;
    bit [NUM_DOMAINS-1:0] room_block = '0;
    int hold_count[NUM_DOMAINS];
    longint reads_of[NUM_DOMAINS];
    longint offer_pick_cycle = -1;
    longint prefetch_gap[$];
    int pop_pct = 60;
    int lat_min = 5;
    int lat_max = 60;
    int beat_pct = 80;
    int offer_pct = 50;
    int pop_every = 0;
    // Pops picked a cycle ahead from the heads shown then, as emp_sched
    // grants its registered candidates, and queues held without pops
    bit pop_ahead = 0;
    bit pick_next[NUM_QUEUES];
    bit [NUM_QUEUES-1:0] pop_hold = '0;
    int stop_pct = 0;

    // Counters
    longint items_checked = 0;
    longint jobs_done = 0;
    longint faults_seen = 0;
    longint zeros_seen = 0;
    longint empties_seen = 0;
    longint splits_seen = 0;
    longint aborts_seen = 0;
    longint stops_seen = 0;
    longint aborts_unstarted = 0;
    longint grads_seen = 0;
    longint grad_splits_seen = 0;
    longint upds_seen = 0;
    longint states_seen = 0;
    longint upd_zeros_seen = 0;
    longint upd_faults_seen = 0;
    longint upd_mid_aborts = 0;
    longint upd_aborts_seen = 0;
    longint upd_stops_seen = 0;
    longint starved = 0;
    longint gap_pops = 0;
    longint converted_pops = 0;
    longint drops_seen = 0;
    int     mean_lens[$] = '{1, 2, 3, 0, 5, 7, 1, 1, 10, 33, 1000, 4, 6};
    int     track_q = -1;
    longint track_end = -1;
    longint gap_jobs = 0;
    longint late_reads = 0;
    longint max_gap = 0;
    longint pops_total = 0;
    bit     measuring = 0;
    int     warm_items = 1;
    longint warm_mark = 0;

    function automatic longint unsigned mf(logic [RM_W-1:0] m, int lsb, int w);
        longint unsigned v = 64'(m >> lsb);
        if (w < 64) v &= (64'd1 << w) - 1;
        return v;
    endfunction

    // The live job of a queue whose arrays hold a line, or -1
    function automatic int line_owner(int q, longint unsigned line);
        foreach (live[q][k]) begin
            job_c j = live[q][k];
            int isz = j.idx64 ? 8 : 4;
            int osz = j.off64 ? 8 : 4;
            if (j.code != 0) continue;
            if (line >= (j.oa >> 6) && line <= ((j.oa + (j.nb + 1) * osz - 1) >> 6)) return k;
            if (j.ni > 0 && line >= (j.ia >> 6) && line <= ((j.ia + j.ni * isz - 1) >> 6)) return k;
            if (j.mode == MODE_WSUM && j.ni > 0 && line >= (j.wa >> 6) &&
                line <= ((j.wa + j.ni * 4 - 1) >> 6)) return k;
        end
        return -1;
    endfunction

    function automatic void fail(string msg);
        $fatal(1, "cycle %0d: %s", cycle, msg);
    endfunction

    // The entry an update job may report when it is cut before its first
    // item: zero, or offsets[0] once that has been read
    function automatic bit unstarted_entry(job_c j, longint unsigned entry);
        int osz = j.off64 ? 8 : 4;
        longint unsigned first;
        if (entry == 0) return 1;
        if (j.code != 0 || is_err(j.oa)) return 0;
        first = rdn(j.oa, osz);
        if (!j.off64) first = longint'(int'(first[31:0]));
        return first < (64'd1 << 24) && entry == first;
    endfunction

    // Compare one popped item against the job's expected stream
    function automatic void check_item(int q, logic [RM_W-1:0] m, longint unsigned addr, int split);
        job_c            j;
        item_t           e;
        int              kind = int'(mf(m, RM_KIND_LSB, KIND_W));
        longint unsigned len = mf(m, RM_LEN_LSB, LEN_W);
        bit              match;
        if (live[q].size() == 0) fail($sformatf("queue %0d: item kind %0d with no live job", q, kind));
        j = live[q][0];
        if (mf(m, RM_JSLOT_LSB, JSLOT_W) != j.jslot || mf(m, RM_DOMAIN_LSB, DOMAIN_W) != j.domain)
            fail($sformatf("queue %0d: jslot/domain %0d/%0d, expected %0d/%0d", q,
                           mf(m, RM_JSLOT_LSB, JSLOT_W), mf(m, RM_DOMAIN_LSB, DOMAIN_W), j.jslot, j.domain));
        if (j.first_pop < 0) begin
            j.first_pop = cycle;
            if (track_q == q && track_end >= 0) begin
                if (cycle - track_end > max_gap) max_gap = cycle - track_end;
                track_end = -1;
            end
        end
        if (kind == KIND_END) j.end_pop = cycle;
        if (mf(m, RM_SLOT_LSB, SLOT_W) != j.slot)
            fail($sformatf("queue %0d: slot %0d, expected %0d", q, mf(m, RM_SLOT_LSB, SLOT_W), j.slot));
        if (m[RM_CACHE_BIT] != (kind == KIND_ROW && j.cacheable))
            fail($sformatf("queue %0d: cache bit %0d on kind %0d of a job with cacheable %0d", q, m[RM_CACHE_BIT],
                           kind, j.cacheable));
        if (m[RM_UPD_BIT] != j.update || m[RM_STATE_BIT] != (j.update && j.adagrad) ||
            mf(m, RM_ENT_LSB, ENT_W) != 0)
            fail($sformatf("queue %0d: update bits %0d/%0d entry slot %0d on kind %0d, expected %0d/%0d/0", q,
                           m[RM_UPD_BIT], m[RM_STATE_BIT], mf(m, RM_ENT_LSB, ENT_W), kind, j.update,
                           j.update && j.adagrad));
        items_checked++;
        if (j.aborted) begin
            if (kind != KIND_END) fail($sformatf("queue %0d: expected END after ABORTED, got %0d", q, kind));
            // A job cut in emp_idx_out ends with the walker's entry, which
            // lies past the FAULT's. Only the FAULT's entry is reported.
            if (j.update && len < j.cut_entry)
                fail($sformatf("queue %0d: END entry %0d after ABORTED at entry %0d", q, len, j.cut_entry));
            finish_job(q);
            return;
        end
        e = j.exp[j.pos];
        match = (kind == e.kind) && (len == e.len);
        if (match) begin
            case (kind)
                KIND_ROW, KIND_ZERO, KIND_UPD, KIND_GRAD: begin
                    match = mf(m, RM_BAG_LSB, BAG_W) == e.bag && mf(m, RM_PART_LSB, 2) == e.part &&
                            m[RM_FIRST_BIT] == e.first && m[RM_LAST_BIT] == e.last &&
                            mf(m, RM_WEIGHT_LSB, FP_W) == e.weight && mf(m, RM_DIM_LSB, DIM_W) == j.dim &&
                            mf(m, RM_FMT_LSB, FMT_W) == e.fmt && mf(m, RM_MODE_LSB, MODE_W) == j.mode;
                    if (kind != KIND_ZERO)
                        match = match && addr == e.addr && mf(m, RM_DETAIL_LSB, DETAIL_W) == e.addr &&
                                mf(m, RM_SKIP_LSB, 4) == (e.addr >> 2) % 16 &&
                                mf(m, RM_NLINES_LSB, ROW_LINES_W) == e.nlines && split == e.split;
                end
                KIND_EMPTY: begin
                    match = mf(m, RM_BAG_LSB, BAG_W) == e.bag && m[RM_LAST_BIT] == 1 &&
                            mf(m, RM_DIM_LSB, DIM_W) == j.dim && mf(m, RM_MODE_LSB, MODE_W) == j.mode;
                end
                KIND_FAULT: begin
                    match = mf(m, RM_BAG_LSB, BAG_W) == e.bag && mf(m, RM_CODE_LSB, CODE_W) == e.code &&
                            mf(m, RM_DETAIL_LSB, DETAIL_W) == e.detail;
                end
                default: ;
            endcase
        end
        if (match) begin
            if (kind == KIND_FAULT) begin
                j.fault_seen = 1;
                faults_seen++;
                if (j.update) upd_faults_seen++;
            end
            if (kind == KIND_ZERO) zeros_seen++;
            if (kind == KIND_ZERO && j.update) upd_zeros_seen++;
            if (kind == KIND_EMPTY) empties_seen++;
            if (kind == KIND_GRAD) grads_seen++;
            if (kind == KIND_GRAD && split < e.nlines) grad_splits_seen++;
            if (kind == KIND_UPD) upds_seen++;
            if (kind == KIND_UPD && j.adagrad) states_seen++;
            if ((kind == KIND_ROW || kind == KIND_UPD) && split < e.nlines) splits_seen++;
            if (kind == KIND_EMPTY || ((kind == KIND_ROW || kind == KIND_ZERO || kind == KIND_UPD) && e.last))
                j.cur_bag = int'(e.bag) + 1;
            else if (kind == KIND_ROW || kind == KIND_ZERO || kind == KIND_UPD || kind == KIND_GRAD)
                j.cur_bag = int'(e.bag);
            j.pos++;
            if (kind == KIND_END) finish_job(q);
            return;
        end
        // Cut by an abort or a reorder buffer stop. An update job skips its
        // empty bags without an item, so its walker may already be past
        // cur_bag, but never past the next expected item. Its stop point is
        // the entry of the next expected item.
        if (j.abort_cut && !j.fault_seen && kind == KIND_FAULT && mf(m, RM_CODE_LSB, CODE_W) == CODE_ABORTED &&
            mf(m, RM_DETAIL_LSB, DETAIL_W) == 0 && cut_bag_ok(j, mf(m, RM_BAG_LSB, BAG_W), e) &&
            (!j.update || len == e.len || (j.pos == 0 && unstarted_entry(j, len)))) begin
            j.aborted = 1;
            j.cut_entry = len;
            aborts_seen++;
            if (j.update) upd_aborts_seen++;
            if (j.pos == 0) aborts_unstarted++;
            if (j.update && (e.kind == KIND_UPD || e.kind == KIND_ZERO) && !(e.first && e.part == 0))
                upd_mid_aborts++;
            return;
        end
        if (kind == KIND_END && (j.stop_cut || (j.abort_cut && j.fault_seen)) && (!j.update || len == e.len)) begin
            stops_seen++;
            if (j.update) upd_stops_seen++;
            finish_job(q);
            return;
        end
        fail($sformatf("queue %0d jslot %0d item %0d: got kind %0d bag %0d len %0d code %0h detail %0h addr %0h split %0d, expected kind %0d bag %0d len %0d code %0h detail %0h addr %0h split %0d (cut %0d/%0d)",
                       q, j.jslot, j.pos, kind, mf(m, RM_BAG_LSB, BAG_W), len, mf(m, RM_CODE_LSB, CODE_W),
                       mf(m, RM_DETAIL_LSB, DETAIL_W), addr, split, e.kind, e.bag, e.len, e.code, e.detail, e.addr,
                       e.split, j.abort_cut, j.stop_cut));
    endfunction

    function automatic bit cut_bag_ok(job_c j, longint unsigned bag, item_t e);
        longint unsigned ahead = (e.kind == KIND_END) ? longint'(j.nb) : e.bag;
        if (!j.update) return bag == j.cur_bag;
        return bag >= j.cur_bag && bag <= ahead;
    endfunction

    function automatic void finish_job(int q);
        job_c j = live[q].pop_front();
        // Gap from a job's END to the next job's first item, and whether the
        // next job's arrays were read before the END
        if (live[q].size() > 0 && track_q == q) begin
            job_c n = live[q][0];
            if (n.code == 0 && j.code == 0) begin
                gap_jobs++;
                if (n.first_read < 0 || n.first_read > j.end_pop) late_reads++;
                track_end = j.end_pop;
            end
        end
        jobs_done++;
        if (live[q].size() == 0 && abort_lvl[q]) abort_lvl[q] = 0;
    endfunction

    // ------------------------------------------------------------------
    // Sampling at the clock edge
    always @(posedge clk) begin
        if (rst_n) begin
            // Job broadcast
            if (dfetch_job_valid && idx_job_ready) begin
                if (abort_lvl[offer.q]) offer.abort_cut = 1;
                live[offer.q].push_back(offer);
                offering = 0;
            end
            // Array read accepted
            if (idx_rd_valid && !sched_idx_room[idx_rd_domain])
                fail($sformatf("array read offered for domain %0d without room", idx_rd_domain));
            if (idx_rd_valid && sched_idx_rd_ready) begin
                read_t r;
                hold_count[idx_rd_domain]++;
                reads_of[idx_rd_domain]++;
                r.q = idx_rd_queue;
                r.sline = idx_rd_sline;
                r.addr = idx_rd_addr;
                r.beats = idx_rd_beats;
                r.done = 0;
                r.ready_at = cycle + lat_min + $urandom % (lat_max - lat_min + 1);
                for (int k = 0; k < r.beats; k++) begin
                    automatic int owner = line_owner(r.q, (r.addr >> 6) + k);
                    if (owner < 0)
                        fail($sformatf("queue %0d reads line %0h outside its jobs' arrays", r.q, (r.addr >> 6) + k));
                    if (live[r.q][owner].first_read < 0) live[r.q][owner].first_read = cycle;
                end
                reads.push_back(r);
            end
            // Row pops, and the stop events of emp_idx_out
            for (int q = 0; q < NUM_QUEUES; q++) begin
                if (out_drop[q]) drops_seen++;
                if (sched_row_pop[q] && !idx_row_valid[q]) gap_pops++;
                if (sched_row_pop[q] && out_convert[q]) converted_pops++;
                if (sched_row_pop[q]) begin
                    pops_total++;
                    check_item(q, idx_row_meta[q*RM_W+:RM_W], idx_row_addr[q*ADDR_W+:ADDR_W],
                               int'(idx_row_split[q*ROW_LINES_W+:ROW_LINES_W]));
                end
            end
        end
    end

    // Driving between edges
    always @(negedge clk) begin
        sched_row_pop <= '0;
        rob_stop_valid <= 1'b0;
        rdq_stage_valid <= 1'b0;
        if (!rst_n) begin
            dfetch_job_valid <= 1'b0;
            sched_idx_rd_ready <= 1'b0;
            sched_idx_room <= '0;
        end else begin
            // Offer the next job of a queue with room
            if (!offering && ($urandom % 100 < offer_pct)) begin
                automatic int start = $urandom % NUM_QUEUES;
                for (int k = 0; k < NUM_QUEUES; k++) begin
                    automatic int q = (start + k) % NUM_QUEUES;
                    if (!offering && send_q[q].size() > 0 && live[q].size() < JOBS_PER_QUEUE && !abort_lvl[q]) begin
                        offer = send_q[q].pop_front();
                        offer.jslot = q * JOBS_PER_QUEUE + seq[q];
                        seq[q] = (seq[q] + 1) % JOBS_PER_QUEUE;
                        model(offer);
                        offering = 1;
                    end
                end
            end
            dfetch_job_valid <= offering;
            if (offering) begin
                dfetch_job_jslot <= JSLOT_W'(offer.jslot);
                dfetch_job_domain <= DOMAIN_W'(offer.domain);
                dfetch_job_slot <= SLOT_W'(offer.slot);
                dfetch_job_cacheable <= offer.cacheable;
                dfetch_job_code <= CODE_W'(offer.code);
                dfetch_job_detail <= offer.detail;
                dfetch_job_row_base <= ADDR_W'(offer.row_base);
                dfetch_job_rows <= offer.rows;
                dfetch_job_stride <= STRIDE_W'(offer.stride);
                dfetch_job_dim <= DIM_W'(offer.dim);
                dfetch_job_fmt <= FMT_W'(offer.fmt);
                dfetch_job_mode <= MODE_W'(offer.mode);
                dfetch_job_idx64 <= offer.idx64;
                dfetch_job_off64 <= offer.off64;
                dfetch_job_oob_fault <= offer.oob;
                dfetch_job_num_bags <= COUNT_W'(offer.nb);
                dfetch_job_num_indices <= COUNT_W'(offer.ni);
                dfetch_job_index_addr <= ADDR_W'(offer.ia);
                dfetch_job_offset_addr <= ADDR_W'(offer.oa);
                dfetch_job_weight_addr <= ADDR_W'(offer.wa);
                dfetch_job_update <= offer.update;
                dfetch_job_adagrad <= offer.adagrad;
                // A gather's output address must not reach its items
                dfetch_job_out_addr <= ADDR_W'(offer.update ? offer.ga : offer.ia ^ offer.oa ^ 64'h5A5A_0000_0040);
            end else begin
                dfetch_job_jslot <= JSLOT_W'($urandom);
                dfetch_job_detail <= {$urandom, $urandom};
            end

            // Read acceptance: an offer is taken when its domain has room
            begin
                automatic bit [NUM_DOMAINS-1:0] room;
                for (int d = 0; d < NUM_DOMAINS; d++) begin
                    if (!room_block[d] && hold_count[d] > 0 && ($urandom % 100 < room_drain_pct)) hold_count[d]--;
                    room[d] = (hold_count[d] < 4);
                end
                sched_idx_room <= room;
                sched_idx_rd_ready <= room[idx_rd_domain];
            end

            // One beat of a random due read, in order within the read
            if ($urandom % 100 < beat_pct) begin
                automatic int due[$];
                foreach (reads[k]) if (reads[k].ready_at <= cycle) due.push_back(k);
                if (due.size() > 0) begin
                    automatic int k = due[$urandom % due.size()];
                    automatic read_t r = reads[k];
                    automatic longint unsigned line = (r.addr >> 6) + r.done;
                    automatic bit err = line_err.exists(line);
                    rdq_stage_valid <= 1'b1;
                    rdq_stage_line <= STAGE_ID_W'(r.sline + r.done);
                    rdq_r_err <= err;
                    if (err) rdq_r_data <= {16{$urandom}};
                    else rdq_r_data <= mem.exists(line) ? mem[line] : '0;
                    r.done++;
                    if (r.done == r.beats) reads.delete(k);
                    else reads[k] = r;
                end
            end

            // Row pops with backpressure, or one pop slot every pop_every cycles
            for (int q = 0; q < NUM_QUEUES; q++) begin
                automatic bit want = (pop_every != 0) ? (cycle % pop_every == 0) : ($urandom % 100 < pop_pct);
                want = want && !pop_hold[q];
                if (pop_ahead) begin
                    sched_row_pop[q] <= pick_next[q];
                    pick_next[q] = want && idx_row_valid[q] && !pick_next[q];
                end else if (want && idx_row_valid[q]) begin
                    sched_row_pop[q] <= 1'b1;
                end
                if (want && !idx_row_valid[q] && measuring && live[q].size() > 0 && pops_total >= warm_mark) starved++;
            end

            // Reorder buffer stop for a job already emitting
            if (stop_pct != 0 && ($urandom % 1000 < stop_pct)) begin
                automatic int q = $urandom % NUM_QUEUES;
                if (live[q].size() > 0 && live[q][0].pos > 0 && !live[q][0].stop_cut) begin
                    rob_stop_valid <= 1'b1;
                    rob_stop_jslot <= JSLOT_W'(live[q][0].jslot);
                    live[q][0].stop_cut = 1;
                end
            end
        end
        for (int q = 0; q < NUM_QUEUES; q++) abort_q_stop[q] <= abort_lvl[q];
    end

    // ------------------------------------------------------------------
    // Sequencing helpers
    function automatic int outstanding();
        int n = offering ? 1 : 0;
        for (int q = 0; q < NUM_QUEUES; q++) n += send_q[q].size() + live[q].size();
        return n;
    endfunction

    task automatic drain(string phase, longint limit);
        longint t0 = cycle;
        while (outstanding() != 0) begin
            @(posedge clk);
            if (cycle - t0 > limit) fail($sformatf("%s: traffic did not drain, %0d jobs left", phase, outstanding()));
        end
        repeat (5) @(posedge clk);
        if (reads.size() != 0) fail($sformatf("%s: %0d reads still open after the last END", phase, reads.size()));
        if (idx_row_valid != 0) fail($sformatf("%s: row item left after the last END", phase));
        $display("%s: done at cycle %0d, %0d jobs, %0d items checked", phase, cycle, jobs_done, items_checked);
    endtask

    task automatic do_reset(int cycles);
        @(negedge clk);
        rst_n = 1'b0;
        offering = 0;
        reads.delete();
        for (int q = 0; q < NUM_QUEUES; q++) begin
            send_q[q].delete();
            live[q].delete();
            seq[q] = 0;
            abort_lvl[q] = 0;
            pick_next[q] = 0;
        end
        for (int d = 0; d < NUM_DOMAINS; d++) hold_count[d] = 0;
        repeat (cycles) @(negedge clk);
        rst_n = 1'b1;
    endtask

    // A directed job: offsets, indices and weights given as lists
    function automatic job_c directed(int q, bit idx64, bit off64, int mode, bit oob, int unsigned rows,
                                      int unsigned stride, int fmt, int dim, longint unsigned base,
                                      longint unsigned offs[$], longint unsigned idxs[$], bit update = 0,
                                      bit adagrad = 0);
        job_c j = new();
        int isz = idx64 ? 8 : 4;
        int osz = off64 ? 8 : 4;
        j.q = q;
        j.domain = q % NUM_DOMAINS;
        j.code = 0;
        j.detail = 0;
        j.slot = q % SLOTS_PER_DOMAIN;
        j.cacheable = q % 2;
        j.row_base = base;
        j.rows = rows;
        j.stride = stride;
        j.dim = dim;
        j.fmt = fmt;
        j.mode = mode;
        j.idx64 = idx64;
        j.off64 = off64;
        j.oob = oob;
        j.nb = offs.size() - 1;
        j.ni = idxs.size();
        j.oa = alloc(offs.size() * osz, osz);
        j.ia = alloc((idxs.size() + 1) * isz, isz);
        j.wa = alloc((idxs.size() + 1) * 4, 4);
        foreach (offs[k]) wrn(j.oa + k * osz, offs[k], osz);
        foreach (idxs[k]) begin
            wrn(j.ia + k * isz, idxs[k], isz);
            wrn(j.wa + k * 4, 32'h3F00_0000 + k, 4);
        end
        if (update) make_update(j, adagrad);
        return j;
    endfunction

    // Rate run: njobs jobs on each of the first nq queues, all BF16 at
    // dimension 128
    task automatic rate_run(string name, int nq, int nbags, int every, int mode = MODE_SUM, int bag_len = 32,
                            output real rate, input int njobs = 1, input bit update = 0);
        longint t0, t1, items0;
        for (int q = 0; q < nq; q++) begin
            for (int k = 0; k < njobs; k++) begin
                longint unsigned offs[$];
                longint unsigned idxs[$];
                for (int b = 0; b <= nbags; b++) offs.push_back(bag_len * b);
                for (int i = 0; i < bag_len * nbags; i++) idxs.push_back($urandom % (1 << 20));
                send_q[q].push_back(directed(q, 0, 0, mode, 0, 1 << 20, 256, FMT_BF16, 128,
                                             64'h0000_0200_0000_0000, offs, idxs, update));
            end
        end
        pop_every = every;
        pop_pct = 100;
        // Reads of one job start land up to one latency spread apart, so the
        // first two bags are a warm-up
        warm_items = 64;
        warm_mark = 64'h7FFF_FFFF_FFFF_FFFF;
        measuring = 1;
        starved = 0;
        wait (live[0].size() > 0 && live[0][0].pos > 0);
        t0 = cycle;
        items0 = pops_total;
        warm_mark = pops_total + warm_items;
        while (outstanding() != 0) @(posedge clk);
        t1 = cycle;
        measuring = 0;
        rate = real'(pops_total - items0) / real'(t1 - t0);
        $display("%s: %0d row items in %0d cycles, %0.3f items per cycle, %0d empty pop slots after item %0d",
                 name, pops_total - items0, t1 - t0, rate, starved, warm_items);
        pop_every = 0;
    endtask

    // ------------------------------------------------------------------
    initial begin
        longint unsigned offs[$];
        longint unsigned idxs[$];
        job_c j;
        int unsigned seed;

        seed = SEED;
        if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
        void'($urandom(seed));
        dfetch_job_valid = 1'b0;
        sched_idx_rd_ready = 1'b0;
        sched_idx_room = '0;
        dfetch_job_slot = '0;
        dfetch_job_cacheable = 1'b0;
        dfetch_job_update = 1'b0;
        dfetch_job_adagrad = 1'b0;
        dfetch_job_out_addr = '0;
        sched_row_pop = '0;
        rdq_stage_valid = 1'b0;
        rob_stop_valid = 1'b0;
        abort_q_stop = '0;
        // Reset falls after time zero so the asynchronous reset takes effect at once
        #1 rst_n = 1'b0;
        repeat (4) @(negedge clk);
        rst_n = 1'b1;

        // Directed: int32, offsets from 3, empty bag, bag of one, index equal to rows (zero policy)
        offs = '{3, 3, 4, 9, 9, 12};
        idxs = '{0, 0, 0, 7, 99, 100, 5, 0, 1, 2, 100, 4, 8};
        send_q[0].push_back(directed(0, 0, 0, MODE_SUM, 0, 100, 64, FMT_FP32, 16, 64'h10_0000, offs, idxs));
        // Same under the fault policy: INDEX_OOB with detail 100 in bag 2
        send_q[0].push_back(directed(0, 0, 0, MODE_SUM, 1, 100, 64, FMT_FP32, 16, 64'h10_0000, offs, idxs));
        // int64 indices and offsets, weighted sum
        send_q[1].push_back(directed(1, 1, 1, MODE_WSUM, 0, 1000, 128, FMT_FP16, 64, 64'h20_0000,
                                     '{0, 2, 2, 5}, '{999, 1, 1000, 3, 64'hFFFF_FFFF_FFFF_FFFF}));
        // Negative int32 index: ZERO under zero policy, INDEX_OOB with sign-extended detail under fault
        send_q[2].push_back(directed(2, 0, 1, MODE_MEAN, 0, 50, 8, FMT_BF16, 8, 64'h30_0000,
                                     '{0, 3}, '{1, 32'hFFFF_FFFB, 2}));
        send_q[2].push_back(directed(2, 0, 1, MODE_MEAN, 1, 50, 8, FMT_BF16, 8, 64'h30_0000,
                                     '{0, 3}, '{1, 32'hFFFF_FFFB, 2}));
        // Bad offsets: decreasing, then past num_indices, then negative
        send_q[3].push_back(directed(3, 0, 0, MODE_SUM, 0, 10, 4, FMT_FP32, 8, 64'h40_0000,
                                     '{0, 2, 1, 3}, '{1, 2, 3, 4}));
        send_q[3].push_back(directed(3, 0, 0, MODE_SUM, 0, 10, 4, FMT_FP32, 8, 64'h40_0000,
                                     '{0, 2, 5}, '{1, 2, 3, 4}));
        send_q[3].push_back(directed(3, 0, 0, MODE_SUM, 0, 10, 4, FMT_FP32, 8, 64'h40_0000,
                                     '{32'hFFFF_FFFF, 2}, '{1, 2, 3, 4}));
        // 72-byte stride across a 4 KB page, FP32 dim 16 (64 bytes): rows 56 and 57 straddle
        idxs.delete();
        for (int i = 50; i < 64; i++) idxs.push_back(i);
        send_q[4].push_back(directed(4, 0, 0, MODE_SUM, 0, 4096, 72, FMT_FP32, 16, 64'h50_0000,
                                     '{0, 7, 14}, idxs));
        // INT8 rows, dimension 120 plus scale and bias
        send_q[5].push_back(directed(5, 0, 0, MODE_MAX, 0, 4096, 132, FMT_INT8, 120, 64'h60_0040,
                                     '{0, 4, 8}, '{0, 1, 2, 31, 32, 33, 100, 4095}));
        // Array read errors: an index line consumed, an index line never consumed, an offsets line, a weight line
        j = directed(6, 0, 0, MODE_SUM, 0, 100, 4, FMT_FP32, 8, 64'h70_0000, '{0, 10, 40}, '{});
        for (int i = 0; i < 60; i++) begin
            wrn(j.ia + i * 4, i, 4);
        end
        j.ni = 60;
        line_err[(j.ia + 20 * 4) >> 6] = 1;
        send_q[6].push_back(j);
        j = directed(6, 0, 0, MODE_SUM, 0, 100, 4, FMT_FP32, 8, 64'h70_0000, '{0, 10}, '{});
        for (int i = 0; i < 60; i++) wrn(j.ia + i * 4, i, 4);
        j.ni = 60;
        line_err[(j.ia + 50 * 4) >> 6] = 1;
        send_q[6].push_back(j);
        j = directed(6, 1, 1, MODE_SUM, 0, 100, 4, FMT_FP32, 8, 64'h70_0000,
                     '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11}, '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11});
        line_err[(j.oa + 9 * 8) >> 6] = 1;
        send_q[6].push_back(j);
        j = directed(7, 0, 0, MODE_WSUM, 0, 100, 4, FMT_FP32, 8, 64'h80_0000, '{0, 30, 40}, '{});
        for (int i = 0; i < 40; i++) begin
            wrn(j.ia + i * 4, i, 4);
            wrn(j.wa + i * 4, 32'h4000_0000 + i, 4);
        end
        j.ni = 40;
        line_err[(j.wa + 33 * 4) >> 6] = 1;
        send_q[7].push_back(j);
        // Malformed job between two good ones
        j = new_job(8);
        j.code = CODE_BAD_RANGE;
        j.detail = 64'h1234_5678_9AC0;
        send_q[8].push_back(new_job(8));
        send_q[8].push_back(j);
        send_q[8].push_back(new_job(8));
        drain("directed", 200_000);
        if (faults_seen < 9 || zeros_seen < 3 || empties_seen < 2 || splits_seen < 1)
            fail($sformatf("directed coverage short: %0d faults, %0d zeros, %0d empties, %0d splits",
                           faults_seen, zeros_seen, empties_seen, splits_seen));

        // Random: all queues, reordering, errors, backpressure
        for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 12; k++) send_q[q].push_back(new_job(q));
        drain("random", 1_000_000);

        // Random with slow memory and rare pops
        lat_min = 40;
        lat_max = 250;
        pop_pct = 20;
        room_drain_pct = 40;
        for (int q = 0; q < NUM_QUEUES; q += 3) for (int k = 0; k < 6; k++) send_q[q].push_back(new_job(q));
        drain("slow memory", 1_000_000);
        lat_min = 5;
        lat_max = 60;
        pop_pct = 60;
        room_drain_pct = 70;

        // Reorder buffer stops
        stop_pct = 20;
        for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 6; k++) send_q[q].push_back(new_job(q));
        drain("rob stop", 1_000_000);
        stop_pct = 0;
        if (stops_seen == 0) fail("no stop was exercised");

        // Aborts in the middle of jobs, with pops picked a cycle ahead as
        // emp_sched picks them, so a pop can fall in the cycle the stop rises
        pop_ahead = 1;
        for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 6; k++) send_q[q].push_back(new_job(q));
        for (int n = 0; n < 12; n++) begin
            int q;
            repeat (100 + $urandom % 400) @(negedge clk);
            q = $urandom % NUM_QUEUES;
            if (live[q].size() > 0 && !abort_lvl[q]) begin
                abort_lvl[q] = 1;
                foreach (live[q][k]) live[q][k].abort_cut = 1;
                if (offering && offer.q == q) offer.abort_cut = 1;
            end
        end
        drain("abort", 1_000_000);
        if (aborts_seen == 0) fail("no abort was exercised");

        // Abort of a queue whose row buffer is full of rows. Pops resume in
        // the cycle of the abort, so the head row is popped in the gap cycle
        // and issues, the next row shows as FAULT(ABORTED) at its own
        // position, and the rest of the job is dropped before its END.
        begin
            longint gaps0;
            longint converted0;
            longint drops0;
            longint aborts0;
            gaps0 = gap_pops;
            converted0 = converted_pops;
            drops0 = drops_seen;
            aborts0 = aborts_seen;
            offs.delete();
            idxs.delete();
            for (int b = 0; b <= 8; b++) offs.push_back(4 * b);
            for (int i = 0; i < 32; i++) idxs.push_back($urandom % 1000);
            pop_pct = 100;
            pop_hold[13] = 1'b1;
            send_q[13].push_back(directed(13, 0, 0, MODE_SUM, 0, 1000, 128, FMT_FP32, 32, 64'hD0_0000, offs, idxs));
            wait (live[13].size() == 1 && dut.u_out.count_all[13*3+:3] == 3'd4);
            repeat (10) @(negedge clk);
            abort_lvl[13] = 1;
            live[13][0].abort_cut = 1;
            pop_hold[13] = 1'b0;
            drain("abort with a full row buffer", 200_000);
            pop_pct = 60;
            $display("abort with a full row buffer: %0d gap pops, %0d converted pops, %0d drops",
                     gap_pops - gaps0, converted_pops - converted0, drops_seen - drops0);
            if (aborts_seen - aborts0 != 1 || gap_pops - gaps0 != 1 || converted_pops - converted0 != 1 ||
                drops_seen - drops0 < 3)
                fail("the full row buffer was not cut at its second row");
        end
        pop_ahead = 0;

        // Reset in mid traffic, then a job offered in the first cycle after reset
        for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 4; k++) send_q[q].push_back(new_job(q));
        repeat (700) @(negedge clk);
        do_reset(3);
        offer_pct = 100;
        for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 5; k++) send_q[q].push_back(new_job(q));
        drain("after reset", 1_000_000);
        offer_pct = 50;

        // Mean bags: every item of a bag carries RN(1/len), checked against the
        // integer model, whose own values are spot-checked first
        if (recip_bits(1) != 32'h3F80_0000 || recip_bits(3) != 32'h3EAA_AAAB || recip_bits(7) != 32'h3E12_4925 ||
            recip_bits(1000) != 32'h3A83_126F || recip_bits(16777215) != 32'h3380_0001)
            fail("reciprocal model disagrees with the reference values");
        offs.delete();
        idxs.delete();
        offs.push_back(0);
        foreach (mean_lens[k]) begin
            offs.push_back(offs[offs.size() - 1] + mean_lens[k]);
            for (int i = 0; i < mean_lens[k]; i++) idxs.push_back(($urandom % 8 == 0) ? 100 + i : $urandom % 100);
        end
        send_q[9].push_back(directed(9, 0, 0, MODE_MEAN, 0, 100, 64, FMT_BF16, 32, 64'h90_0000, offs, idxs));
        send_q[9].push_back(directed(9, 1, 0, MODE_MEAN, 0, 100, 64, FMT_FP32, 8, 64'h90_0000, offs, idxs));
        drain("mean", 200_000);

        // Room filter: domain 2 stops draining its holding FIFO, so it fills
        // and its queues get no offer while every other domain goes on
        for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 4; k++) send_q[q].push_back(new_job(q));
        room_block = 8'b0000_0100;
        begin
            longint reads_then[NUM_DOMAINS];
            longint t0;
            t0 = cycle;
            while (hold_count[2] != 4) begin
                @(negedge clk);
                if (cycle - t0 > 5000) fail("blocked domain's holding FIFO did not fill");
            end
            for (int d = 0; d < NUM_DOMAINS; d++) reads_then[d] = reads_of[d];
            repeat (1500) @(negedge clk);
            if (reads_of[2] != reads_then[2]) fail("blocked domain got an array read while full");
            for (int d = 0; d < NUM_DOMAINS; d++)
                if (d != 2 && reads_of[d] == reads_then[d] && (send_q[d].size() + live[d].size() +
                                                            send_q[d + 8].size() + live[d + 8].size()) > 0)
                    fail($sformatf("domain %0d got no array read while domain 2 was blocked", d));
        end
        room_block = '0;
        drain("room", 1_000_000);

        // Aborts while the next jobs' arrays are already being read
        for (int k = 0; k < 4; k++) begin
            offs.delete();
            idxs.delete();
            for (int b = 0; b <= 24; b++) offs.push_back(20 * b);
            for (int i = 0; i < 480; i++) idxs.push_back($urandom % 1000);
            send_q[11].push_back(directed(11, 0, 0, (k == 1) ? MODE_WSUM : MODE_SUM, 0, 1000, 64, FMT_FP32, 8,
                                          64'hB0_0000, offs, idxs));
        end
        pop_pct = 30;
        wait (live[11].size() == 4 && live[11][1].first_read >= 0 && live[11][0].pos > 10);
        @(negedge clk);
        abort_lvl[11] = 1;
        foreach (live[11][k]) live[11][k].abort_cut = 1;
        begin
            longint aborts0;
            longint unstarted0;
            aborts0 = aborts_seen;
            unstarted0 = aborts_unstarted;
            drain("abort in prefetch", 200_000);
            if (aborts_seen - aborts0 != 4) fail($sformatf("%0d of 4 prefetched jobs aborted", aborts_seen - aborts0));
            if (aborts_unstarted - unstarted0 != 3)
                fail($sformatf("%0d of 3 prefetched jobs were cut before their first item", aborts_unstarted - unstarted0));
        end
        pop_pct = 60;

        // Back-to-back jobs on one queue: the next job's arrays are read before
        // the END, and its first item follows the END at once
        lat_min = 20;
        lat_max = 40;
        room_drain_pct = 100;
        beat_pct = 100;
        track_q = 10;
        for (int k = 0; k < 6; k++) begin
            offs.delete();
            idxs.delete();
            for (int b = 0; b <= 8; b++) offs.push_back(32 * b);
            for (int i = 0; i < 256; i++) idxs.push_back($urandom % 4096);
            send_q[10].push_back(directed(10, k % 2, k / 3, (k == 4) ? MODE_MEAN : MODE_SUM, 0, 4096, 128, FMT_BF16,
                                          64, 64'hA0_0000, offs, idxs));
        end
        offer_pct = 100;
        pop_every = 1;
        pop_pct = 100;
        drain("back to back", 200_000);
        track_q = -1;
        pop_every = 0;
        $display("back to back: %0d job boundaries, %0d with late array reads, longest END to item gap %0d cycles",
                 gap_jobs, late_reads, max_gap);
        if (gap_jobs != 5 || late_reads != 0 || max_gap > 4)
            fail("a job boundary on one queue waited for its array reads");

        // One item per cycle from one queue, sum and short mean bags
        begin
            real rate;
            rate_run("rate, one queue, short latency", 1, 64, 1, MODE_SUM, 32, rate);
            if (rate < 0.95) fail("one queue issues less than one item per cycle");
            rate_run("rate, one queue, mean bags of 2", 1, 1024, 1, MODE_MEAN, 2, rate);
            if (rate < 0.9) fail("short mean bags are slowed");
        end
        offer_pct = 50;

        // Rates at dimension 128 BF16, bags of 32, memory latency 150 to 250
        lat_min = 150;
        lat_max = 250;
        begin
            real rate;
            rate_run("rate, one queue, pop every cycle", 1, 64, 1, MODE_SUM, 32, rate);
            rate_run("rate, one queue, pop every 4th cycle", 1, 64, 4, MODE_SUM, 32, rate);
            if (starved != 0) fail($sformatf("one queue at one row per 4 cycles waited %0d times", starved));
            rate_run("rate, one queue, 4-bag jobs, pop every 4th cycle", 1, 4, 4, MODE_SUM, 32, rate, 16);
            if (starved != 0) fail($sformatf("one queue with 4-bag jobs waited %0d times at job boundaries", starved));
            rate_run("rate, eight queues, pop every cycle", 8, 16, 1, MODE_SUM, 32, rate);
        end

        // Update jobs, directed. Knobs back to the defaults of the random phases.
        lat_min = 5;
        lat_max = 60;
        pop_pct = 60;
        room_drain_pct = 70;
        beat_pct = 80;
        offer_pct = 50;
        // Offsets from 3, empty bags, a bag of one, zero-policy skips, and the
        // gradient of bag 2 across a 4 KB page; then the fault policy, which
        // stops at entry 5
        offs = '{3, 3, 4, 9, 9, 12};
        idxs = '{0, 0, 0, 7, 99, 100, 5, 0, 1, 2, 100, 4, 8};
        j = directed(0, 0, 0, MODE_SUM, 0, 100, 64, FMT_FP32, 16, 64'h10_0000, offs, idxs, 1, 0);
        j.ga = 64'h123_2F60;
        send_q[0].push_back(j);
        j = directed(0, 0, 0, MODE_SUM, 1, 100, 64, FMT_FP16, 16, 64'h10_0000, offs, idxs, 1, 1);
        j.ga = 64'h123_2F60;
        send_q[0].push_back(j);
        // int64 indices and offsets, weighted sum, Adagrad rows of 132 bytes
        send_q[1].push_back(directed(1, 1, 1, MODE_WSUM, 0, 1000, 196, FMT_BF16, 64, 64'h20_0000,
                                     '{0, 2, 2, 5}, '{999, 1, 1000, 3, 64'hFFFF_FFFF_FFFF_FFFF}, 1, 1));
        // Mean, a negative int32 index, FP32 dim 512 rows from byte 60 of a
        // line: 33 lines with or without the state word
        send_q[2].push_back(directed(2, 0, 1, MODE_MEAN, 0, 50, 2112, FMT_FP32, 512, 64'h30_003C,
                                     '{0, 3}, '{1, 32'hFFFF_FFFB, 2}, 1, 1));
        send_q[2].push_back(directed(2, 0, 1, MODE_MEAN, 1, 50, 2112, FMT_FP32, 512, 64'h30_003C,
                                     '{0, 3}, '{1, 32'hFFFF_FFFB, 2}, 1, 0));
        // Offsets faults: bag 0 decreasing, bag 2 decreasing, negative
        // offsets[0], past num_indices in bag 1, and two empty bags first
        send_q[3].push_back(directed(3, 0, 0, MODE_SUM, 0, 10, 64, FMT_FP32, 8, 64'h40_0000,
                                     '{5, 2, 6}, '{1, 2, 3, 4, 5, 6, 7, 8}, 1, 0));
        send_q[3].push_back(directed(3, 0, 0, MODE_SUM, 0, 10, 64, FMT_FP32, 8, 64'h40_0000,
                                     '{0, 2, 3, 1}, '{1, 2, 3, 4}, 1, 1));
        send_q[3].push_back(directed(3, 0, 0, MODE_SUM, 0, 10, 64, FMT_FP32, 8, 64'h40_0000,
                                     '{32'hFFFF_FFFF, 2}, '{1, 2, 3, 4}, 1, 0));
        send_q[3].push_back(directed(3, 0, 1, MODE_WSUM, 0, 10, 64, FMT_FP32, 8, 64'h40_0000,
                                     '{1, 2, 5}, '{1, 2, 3, 4}, 1, 0));
        send_q[3].push_back(directed(3, 1, 0, MODE_MEAN, 0, 10, 64, FMT_BF16, 8, 64'h40_0000,
                                     '{0, 0, 0, 3}, '{1, 2, 3, 4}, 1, 1));
        // Array read errors: offsets[0], an offsets line in the middle, an
        // index line, a weight line
        j = directed(6, 0, 0, MODE_SUM, 0, 100, 64, FMT_FP32, 8, 64'h70_0000, '{2, 4, 6}, '{1, 2, 3, 4, 5, 6}, 1, 0);
        line_err[j.oa >> 6] = 1;
        send_q[6].push_back(j);
        offs.delete();
        idxs.delete();
        for (int b = 0; b <= 20; b++) offs.push_back(b);
        for (int i = 0; i < 20; i++) idxs.push_back(i);
        j = directed(6, 0, 1, MODE_SUM, 0, 100, 64, FMT_FP32, 8, 64'h70_0000, offs, idxs, 1, 1);
        line_err[(j.oa + 17 * 8) >> 6] = 1;
        send_q[6].push_back(j);
        j = directed(6, 0, 0, MODE_MEAN, 0, 100, 64, FMT_FP16, 8, 64'h70_0000, '{0, 10, 40}, '{}, 1, 0);
        for (int i = 0; i < 60; i++) wrn(j.ia + i * 4, i, 4);
        j.ni = 60;
        line_err[(j.ia + 20 * 4) >> 6] = 1;
        send_q[6].push_back(j);
        j = directed(7, 0, 0, MODE_WSUM, 0, 100, 64, FMT_FP32, 8, 64'h80_0000, '{0, 30, 40}, '{}, 1, 1);
        for (int i = 0; i < 40; i++) begin
            wrn(j.ia + i * 4, i, 4);
            wrn(j.wa + i * 4, 32'h4000_0000 + i, 4);
        end
        j.ni = 40;
        line_err[(j.wa + 33 * 4) >> 6] = 1;
        send_q[7].push_back(j);
        // A malformed update job between two good ones
        j = new_job(8);
        make_update(j, 1);
        j.code = CODE_BAD_RANGE;
        j.detail = 64'h1234_5678_9AC0;
        send_q[8].push_back(directed(8, 0, 0, MODE_SUM, 0, 100, 64, FMT_FP32, 8, 64'h90_0000, '{0, 2}, '{5, 6}, 1, 0));
        send_q[8].push_back(j);
        send_q[8].push_back(directed(8, 0, 0, MODE_SUM, 0, 100, 64, FMT_FP32, 8, 64'h90_0000, '{0, 2}, '{5, 6}, 1, 1));
        // Gathers and updates in turn on one queue, weighted sum changing the
        // staging layout, and mean bags of every length class
        offs.delete();
        idxs.delete();
        offs.push_back(0);
        foreach (mean_lens[k]) begin
            offs.push_back(offs[offs.size() - 1] + mean_lens[k]);
            for (int i = 0; i < mean_lens[k]; i++) idxs.push_back(($urandom % 8 == 0) ? 100 + i : $urandom % 100);
        end
        send_q[9].push_back(directed(9, 0, 0, MODE_MEAN, 0, 100, 64, FMT_BF16, 32, 64'h90_0000, offs, idxs, 1, 1));
        send_q[9].push_back(directed(9, 1, 0, MODE_WSUM, 0, 100, 64, FMT_FP32, 8, 64'h90_0000, offs, idxs));
        send_q[9].push_back(directed(9, 0, 1, MODE_WSUM, 0, 100, 64, FMT_FP32, 8, 64'h90_0000, offs, idxs, 1, 0));
        send_q[9].push_back(directed(9, 1, 1, MODE_MEAN, 0, 100, 64, FMT_FP32, 8, 64'h90_0000, offs, idxs));
        drain("update directed", 400_000);
        if (grads_seen < 20 || grad_splits_seen < 1 || upds_seen < 20 || states_seen < 5 || upd_zeros_seen < 5 ||
            upd_faults_seen < 11)
            fail($sformatf("update coverage short: %0d GRAD, %0d split GRAD, %0d UPD, %0d with state, %0d ZERO, %0d faults",
                           grads_seen, grad_splits_seen, upds_seen, states_seen, upd_zeros_seen, upd_faults_seen));

        // Updates mixed with gathers on every queue: random, with reorder
        // buffer stops, and with aborts
        upd_pct = 50;
        for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 12; k++) send_q[q].push_back(new_job(q));
        drain("update random", 1_000_000);
        begin
            longint stops0;
            stops0 = upd_stops_seen;
            stop_pct = 20;
            for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 6; k++) send_q[q].push_back(new_job(q));
            drain("update rob stop", 1_000_000);
            stop_pct = 0;
            if (upd_stops_seen == stops0) fail("no stop of an update job was exercised");
        end
        pop_ahead = 1;
        begin
            longint aborts0;
            aborts0 = upd_aborts_seen;
            for (int q = 0; q < NUM_QUEUES; q++) for (int k = 0; k < 6; k++) send_q[q].push_back(new_job(q));
            for (int n = 0; n < 12; n++) begin
                int q;
                repeat (100 + $urandom % 400) @(negedge clk);
                q = $urandom % NUM_QUEUES;
                if (live[q].size() > 0 && !abort_lvl[q]) begin
                    abort_lvl[q] = 1;
                    foreach (live[q][k]) live[q][k].abort_cut = 1;
                    if (offering && offer.q == q) offer.abort_cut = 1;
                end
            end
            drain("update abort", 1_000_000);
            if (upd_aborts_seen == aborts0) fail("no abort of an update job was exercised");
        end
        pop_ahead = 0;
        upd_pct = 0;

        // Abort in the middle of a long update bag: the ABORTED fault names
        // the first entry not emitted, and the job behind it is cut unstarted
        begin
            longint mid0;
            longint unstarted0;
            unstarted0 = aborts_unstarted;
            mid0 = upd_mid_aborts;
            for (int k = 0; k < 2; k++) begin
                offs = '{7, 307};
                idxs.delete();
                for (int i = 0; i < 307; i++) idxs.push_back($urandom % 1000);
                send_q[12].push_back(directed(12, k, k, (k == 0) ? MODE_WSUM : MODE_MEAN, 0, 1000, 64, FMT_FP32, 8,
                                              64'hC0_0000, offs, idxs, 1, k));
            end
            pop_pct = 20;
            wait (live[12].size() == 2 && live[12][0].pos > 30);
            @(negedge clk);
            abort_lvl[12] = 1;
            foreach (live[12][k]) live[12][k].abort_cut = 1;
            drain("update abort mid-bag", 200_000);
            pop_pct = 60;
            if (upd_mid_aborts == mid0) fail("the update abort did not land inside the bag");
            if (aborts_unstarted - unstarted0 != 1)
                fail($sformatf("%0d update jobs behind the aborted one were cut unstarted, expected 1",
                               aborts_unstarted - unstarted0));
        end

        // One queue of updates still issues one item per cycle, GRAD included
        begin
            real rate;
            offer_pct = 100;
            rate_run("rate, one queue, update bags of 32", 1, 64, 1, MODE_SUM, 32, rate, 1, 1);
            if (rate < 0.95) fail("one queue of updates issues less than one item per cycle");
            offer_pct = 50;
        end

        $display("items %0d, jobs %0d, faults %0d, zeros %0d, empties %0d, splits %0d, aborts %0d, stops %0d",
                 items_checked, jobs_done, faults_seen, zeros_seen, empties_seen, splits_seen, aborts_seen, stops_seen);
        $display("stop events: %0d pops in a gap cycle, %0d reads popped as FAULT(ABORTED), %0d items dropped",
                 gap_pops, converted_pops, drops_seen);
        $display("update items: %0d GRAD (%0d split), %0d UPD (%0d with state), %0d ZERO, %0d faults, %0d aborts (%0d mid-bag), %0d stops",
                 grads_seen, grad_splits_seen, upds_seen, states_seen, upd_zeros_seen, upd_faults_seen,
                 upd_aborts_seen, upd_mid_aborts, upd_stops_seen);
        $display("TEST PASSED");
        $finish;
    end

endmodule
