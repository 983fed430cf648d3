// Descriptor validation pipeline of emp_dfetch and the job broadcast register.
// Stage 1 parses the descriptor beat, looks up the table slot and evaluates the
// field, count and alignment checks. Stage 2 forms the end of every byte range
// and of both windows of the domain, stage 3 compares them and picks the code.
// The whole pipeline moves together and holds while the job output waits.
module emp_dfetch_check (
    clk,
    rst_n,
    advance,
    valid_s1,
    jslot_s1,
    domain_s1,
    index_s1,
    phase_s1,
    err_s1,
    oob_fault_s1,
    ring_base_s1,
    cpl_base_s1,
    desc_s1,
    regs_w_base,
    regs_w_size,
    regs_s_base,
    regs_s_rows,
    regs_s_stride,
    regs_s_dim,
    regs_s_fmt,
    regs_s_cacheable,
    regs_s_valid,
    regs_s_update,
    regs_s_state,
    dfetch_job_valid,
    dfetch_job_jslot,
    dfetch_job_domain,
    dfetch_job_slot,
    dfetch_job_cacheable,
    dfetch_job_code,
    dfetch_job_detail,
    dfetch_job_row_base,
    dfetch_job_rows,
    dfetch_job_stride,
    dfetch_job_dim,
    dfetch_job_fmt,
    dfetch_job_mode,
    dfetch_job_idx64,
    dfetch_job_off64,
    dfetch_job_oob_fault,
    dfetch_job_num_bags,
    dfetch_job_num_indices,
    dfetch_job_index_addr,
    dfetch_job_offset_addr,
    dfetch_job_weight_addr,
    dfetch_job_out_addr,
    dfetch_job_out_bf16,
    dfetch_job_cookie,
    dfetch_job_cpl_addr,
    dfetch_job_phase,
    dfetch_job_update,
    dfetch_job_adagrad,
    dfetch_job_lr,
    dfetch_job_eps
);

    `include "emp_defs.vh"

    localparam WORD_W = 32;
    localparam DWORD_W = 64;
    localparam END_W = ADDR_W + 1;
    localparam IDX_LEN_W = COUNT_W + 3;
    localparam OFF_LEN_W = COUNT_W + 4;
    localparam W_LEN_W = COUNT_W + 2;
    localparam PROD_W = COUNT_W + DIM_W;
    localparam OUT_LEN_W = PROD_W + 2;
    localparam HIGH_W = DWORD_W - ADDR_W;
    localparam DESC_SHIFT = $clog2(DESC_BYTES);
    localparam CPL_SHIFT = $clog2(CPL_BYTES);
    localparam OUT_ALIGN_W = $clog2(OUT_ALIGN_BYTES);
    localparam [DWORD_W-1:0] RSVD_CTRL = {{WORD_W{1'b0}}, DESC_CTRL_RSVD_MASK};

    input wire clk;
    input wire rst_n;
    input wire advance;
    input wire valid_s1;
    input wire [JSLOT_W-1:0] jslot_s1;
    input wire [DOMAIN_W-1:0] domain_s1;
    input wire [RING_PTR_W-1:0] index_s1;
    input wire phase_s1;
    input wire err_s1;
    input wire oob_fault_s1;
    input wire [ADDR_W-1:0] ring_base_s1;
    input wire [ADDR_W-1:0] cpl_base_s1;
    input wire [LINE_BITS-1:0] desc_s1;
    input wire [NUM_WINDOWS*ADDR_W-1:0] regs_w_base;
    input wire [NUM_WINDOWS*ADDR_W-1:0] regs_w_size;
    input wire [NUM_SLOTS*ADDR_W-1:0] regs_s_base;
    input wire [NUM_SLOTS*ROWS_W-1:0] regs_s_rows;
    input wire [NUM_SLOTS*STRIDE_W-1:0] regs_s_stride;
    input wire [NUM_SLOTS*DIM_W-1:0] regs_s_dim;
    input wire [NUM_SLOTS*FMT_W-1:0] regs_s_fmt;
    input wire [NUM_SLOTS-1:0] regs_s_cacheable;
    input wire [NUM_SLOTS-1:0] regs_s_valid;
    input wire [NUM_SLOTS-1:0] regs_s_update;
    input wire [NUM_SLOTS-1:0] regs_s_state;
    output reg dfetch_job_valid;
    output reg [JSLOT_W-1:0] dfetch_job_jslot;
    output reg [DOMAIN_W-1:0] dfetch_job_domain;
    output reg [SLOT_W-1:0] dfetch_job_slot;
    output reg dfetch_job_cacheable;
    output reg [CODE_W-1:0] dfetch_job_code;
    output reg [DETAIL_W-1:0] dfetch_job_detail;
    output reg [ADDR_W-1:0] dfetch_job_row_base;
    output reg [ROWS_W-1:0] dfetch_job_rows;
    output reg [STRIDE_W-1:0] dfetch_job_stride;
    output reg [DIM_W-1:0] dfetch_job_dim;
    output reg [FMT_W-1:0] dfetch_job_fmt;
    output reg [MODE_W-1:0] dfetch_job_mode;
    output reg dfetch_job_idx64;
    output reg dfetch_job_off64;
    output reg dfetch_job_oob_fault;
    output reg [COUNT_W-1:0] dfetch_job_num_bags;
    output reg [COUNT_W-1:0] dfetch_job_num_indices;
    output reg [ADDR_W-1:0] dfetch_job_index_addr;
    output reg [ADDR_W-1:0] dfetch_job_offset_addr;
    output reg [ADDR_W-1:0] dfetch_job_weight_addr;
    output reg [ADDR_W-1:0] dfetch_job_out_addr;
    output reg dfetch_job_out_bf16;
    output reg [COOKIE_W-1:0] dfetch_job_cookie;
    output reg [ADDR_W-1:0] dfetch_job_cpl_addr;
    output reg dfetch_job_phase;
    output reg dfetch_job_update;
    output reg dfetch_job_adagrad;
    output reg [FP_W-1:0] dfetch_job_lr;
    output reg [FP_W-1:0] dfetch_job_eps;

    // ------------------------------------------------------------------
    // Stage 1: parse and simple checks

    // A beat that came back with an error carries no usable fields
    wire [LINE_BITS-1:0] desc = err_s1 ? {LINE_BITS{1'b0}} : desc_s1;

    wire [WORD_W-1:0]  ctrl        = desc[DESC_CTRL_OFS*8 +: WORD_W];
    wire [WORD_W-1:0]  num_bags    = desc[DESC_NUM_BAGS_OFS*8 +: WORD_W];
    wire [WORD_W-1:0]  num_indices = desc[DESC_NUM_IDX_OFS*8 +: WORD_W];
    wire [WORD_W-1:0]  lr          = desc[DESC_LR_OFS*8 +: WORD_W];
    wire [DWORD_W-1:0] index_addr  = desc[DESC_INDEX_OFS*8 +: DWORD_W];
    wire [DWORD_W-1:0] offset_addr = desc[DESC_OFFSET_OFS*8 +: DWORD_W];
    wire [DWORD_W-1:0] weight_addr = desc[DESC_WEIGHT_OFS*8 +: DWORD_W];
    wire [DWORD_W-1:0] out_addr    = desc[DESC_OUT_OFS*8 +: DWORD_W];
    wire [DWORD_W-1:0] cookie      = desc[DESC_COOKIE_OFS*8 +: DWORD_W];
    wire [WORD_W-1:0]  eps         = desc[DESC_EPS_OFS*8 +: WORD_W];
    wire [WORD_W-1:0]  reserved2   = desc[DESC_RSVD2_OFS*8 +: WORD_W];

    wire [MODE_W-1:0]    mode     = ctrl[DESC_CTRL_MODE_LSB +: MODE_W];
    wire                 idx64    = ctrl[DESC_CTRL_IDX64_BIT];
    wire                 off64    = ctrl[DESC_CTRL_OFF64_BIT];
    wire                 out_bf16 = ctrl[DESC_CTRL_OUTBF_BIT];
    wire                 update   = ctrl[DESC_CTRL_UPDATE_BIT];
    wire                 adagrad  = ctrl[DESC_CTRL_ADAGRAD_BIT];
    wire                 weighted = mode == MODE_WSUM;
    wire [SLOT_W-1:0]    slot_field = ctrl[DESC_CTRL_SLOT_LSB +: SLOT_W];
    // Table slot fields. The domain's four slots are selected from flops
    // first, so only a 4:1 select by the slot field follows the RAM read.
    reg  [SLOTS_PER_DOMAIN*ADDR_W-1:0]   domain_base;
    reg  [SLOTS_PER_DOMAIN*ROWS_W-1:0]   domain_rows;
    reg  [SLOTS_PER_DOMAIN*STRIDE_W-1:0] domain_stride;
    reg  [SLOTS_PER_DOMAIN*DIM_W-1:0]    domain_dim;
    reg  [SLOTS_PER_DOMAIN*FMT_W-1:0]    domain_fmt;
    reg  [SLOTS_PER_DOMAIN-1:0]          domain_cacheable;
    reg  [SLOTS_PER_DOMAIN-1:0]          domain_valid;
    reg  [SLOTS_PER_DOMAIN-1:0]          domain_update;
    reg  [SLOTS_PER_DOMAIN-1:0]          domain_state;
    reg  [ADDR_W-1:0]                    slot_base;
    reg  [ROWS_W-1:0]                    slot_rows;
    reg  [STRIDE_W-1:0]                  slot_stride;
    reg  [DIM_W-1:0]                     dim;
    reg  [FMT_W-1:0]                     slot_fmt;
    reg                                  slot_cacheable;
    reg                                  slot_valid;
    reg                                  slot_update;
    reg                                  slot_state;
    integer d;
    integer k;

    always @* begin
        domain_base      = {(SLOTS_PER_DOMAIN*ADDR_W){1'b0}};
        domain_rows      = {(SLOTS_PER_DOMAIN*ROWS_W){1'b0}};
        domain_stride    = {(SLOTS_PER_DOMAIN*STRIDE_W){1'b0}};
        domain_dim       = {(SLOTS_PER_DOMAIN*DIM_W){1'b0}};
        domain_fmt       = {(SLOTS_PER_DOMAIN*FMT_W){1'b0}};
        domain_cacheable = {SLOTS_PER_DOMAIN{1'b0}};
        domain_valid     = {SLOTS_PER_DOMAIN{1'b0}};
        domain_update    = {SLOTS_PER_DOMAIN{1'b0}};
        domain_state     = {SLOTS_PER_DOMAIN{1'b0}};
        for (d = 0; d < NUM_DOMAINS; d = d + 1) begin
            domain_base      = domain_base | ({(SLOTS_PER_DOMAIN*ADDR_W){domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_base[d*SLOTS_PER_DOMAIN*ADDR_W +: SLOTS_PER_DOMAIN*ADDR_W]);
            domain_rows      = domain_rows | ({(SLOTS_PER_DOMAIN*ROWS_W){domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_rows[d*SLOTS_PER_DOMAIN*ROWS_W +: SLOTS_PER_DOMAIN*ROWS_W]);
            domain_stride    = domain_stride | ({(SLOTS_PER_DOMAIN*STRIDE_W){domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_stride[d*SLOTS_PER_DOMAIN*STRIDE_W +: SLOTS_PER_DOMAIN*STRIDE_W]);
            domain_dim       = domain_dim | ({(SLOTS_PER_DOMAIN*DIM_W){domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_dim[d*SLOTS_PER_DOMAIN*DIM_W +: SLOTS_PER_DOMAIN*DIM_W]);
            domain_fmt       = domain_fmt | ({(SLOTS_PER_DOMAIN*FMT_W){domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_fmt[d*SLOTS_PER_DOMAIN*FMT_W +: SLOTS_PER_DOMAIN*FMT_W]);
            domain_cacheable = domain_cacheable | ({SLOTS_PER_DOMAIN{domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_cacheable[d*SLOTS_PER_DOMAIN +: SLOTS_PER_DOMAIN]);
            domain_valid     = domain_valid | ({SLOTS_PER_DOMAIN{domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_valid[d*SLOTS_PER_DOMAIN +: SLOTS_PER_DOMAIN]);
            domain_update    = domain_update | ({SLOTS_PER_DOMAIN{domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_update[d*SLOTS_PER_DOMAIN +: SLOTS_PER_DOMAIN]);
            domain_state     = domain_state | ({SLOTS_PER_DOMAIN{domain_s1 == d[DOMAIN_W-1:0]}} &
                               regs_s_state[d*SLOTS_PER_DOMAIN +: SLOTS_PER_DOMAIN]);
        end
    end

    always @* begin
        slot_base      = {ADDR_W{1'b0}};
        slot_rows      = {ROWS_W{1'b0}};
        slot_stride    = {STRIDE_W{1'b0}};
        dim            = {DIM_W{1'b0}};
        slot_fmt       = {FMT_W{1'b0}};
        slot_cacheable = 1'b0;
        slot_valid     = 1'b0;
        slot_update    = 1'b0;
        slot_state     = 1'b0;
        for (k = 0; k < SLOTS_PER_DOMAIN; k = k + 1) begin
            slot_base      = slot_base | ({ADDR_W{slot_field == k[SLOT_W-1:0]}} & domain_base[k*ADDR_W +: ADDR_W]);
            slot_rows      = slot_rows | ({ROWS_W{slot_field == k[SLOT_W-1:0]}} & domain_rows[k*ROWS_W +: ROWS_W]);
            slot_stride    = slot_stride | ({STRIDE_W{slot_field == k[SLOT_W-1:0]}} &
                             domain_stride[k*STRIDE_W +: STRIDE_W]);
            dim            = dim | ({DIM_W{slot_field == k[SLOT_W-1:0]}} & domain_dim[k*DIM_W +: DIM_W]);
            slot_fmt       = slot_fmt | ({FMT_W{slot_field == k[SLOT_W-1:0]}} & domain_fmt[k*FMT_W +: FMT_W]);
            slot_cacheable = slot_cacheable | ((slot_field == k[SLOT_W-1:0]) & domain_cacheable[k]);
            slot_valid     = slot_valid | ((slot_field == k[SLOT_W-1:0]) & domain_valid[k]);
            slot_update    = slot_update | ((slot_field == k[SLOT_W-1:0]) & domain_update[k]);
            slot_state     = slot_state | ((slot_field == k[SLOT_W-1:0]) & domain_state[k]);
        end
    end

    // ADAGRAD, LR and EPS are reserved in a gather
    wire bad_slot  = !slot_valid || (update && (!slot_update || (adagrad && !slot_state)));
    wire upd_bad   = update ? ((mode == MODE_MAX) || out_bf16)
                            : (adagrad || (lr != {WORD_W{1'b0}}) || (eps != {WORD_W{1'b0}}));
    wire bad_field = ((ctrl & RSVD_CTRL[WORD_W-1:0]) != {WORD_W{1'b0}}) || upd_bad ||
                     (reserved2 != {WORD_W{1'b0}}) ||
                     (index_addr[DWORD_W-1:ADDR_W] != {HIGH_W{1'b0}}) ||
                     (offset_addr[DWORD_W-1:ADDR_W] != {HIGH_W{1'b0}}) ||
                     (out_addr[DWORD_W-1:ADDR_W] != {HIGH_W{1'b0}}) ||
                     (weighted && (weight_addr[DWORD_W-1:ADDR_W] != {HIGH_W{1'b0}}));
    wire bad_count = (num_bags == {WORD_W{1'b0}}) ||
                     (num_bags[WORD_W-1:COUNT_W] != {(WORD_W-COUNT_W){1'b0}}) ||
                     (num_indices[WORD_W-1:COUNT_W] != {(WORD_W-COUNT_W){1'b0}});
    wire bad_align = (idx64 ? (index_addr[2:0] != 3'd0) : (index_addr[1:0] != 2'd0)) ||
                     (off64 ? (offset_addr[2:0] != 3'd0) : (offset_addr[1:0] != 2'd0)) ||
                     (weighted && (weight_addr[1:0] != 2'd0)) ||
                     (out_addr[OUT_ALIGN_W-1:0] != {OUT_ALIGN_W{1'b0}});

    // Byte lengths of the arrays
    wire [COUNT_W-1:0]   bags      = num_bags[COUNT_W-1:0];
    wire [COUNT_W-1:0]   indices   = num_indices[COUNT_W-1:0];
    wire [IDX_LEN_W-1:0] idx_len   = idx64 ? {indices, 3'b000} : {1'b0, indices, 2'b00};
    wire [COUNT_W:0]     off_count = {1'b0, bags} + 1'b1;
    wire [OFF_LEN_W-1:0] off_len   = off64 ? {off_count, 3'b000} : {1'b0, off_count, 2'b00};
    wire [W_LEN_W-1:0]   w_len     = {indices, 2'b00};
    wire [PROD_W-1:0]    out_prod  = bags * dim;

    wire [ADDR_W-1:0] desc_addr = ring_base_s1 + {{(ADDR_W-RING_PTR_W-DESC_SHIFT){1'b0}}, index_s1, {DESC_SHIFT{1'b0}}};
    wire [ADDR_W-1:0] cpl_addr  = cpl_base_s1 + {{(ADDR_W-RING_PTR_W-CPL_SHIFT){1'b0}}, index_s1, {CPL_SHIFT{1'b0}}};

    reg                  valid_s2;
    reg  [JSLOT_W-1:0]   jslot_s2;
    reg  [DOMAIN_W-1:0]  domain_s2;
    reg  [SLOT_W-1:0]    slot_s2;
    reg                  cacheable_s2;
    reg                  phase_s2;
    reg                  oob_fault_s2;
    reg                  err_s2;
    reg                  bad_slot_s2;
    reg                  bad_field_s2;
    reg                  bad_count_s2;
    reg                  bad_align_s2;
    reg  [ADDR_W-1:0]    desc_addr_s2;
    reg  [ADDR_W-1:0]    cpl_addr_s2;
    reg  [ADDR_W-1:0]    row_base_s2;
    reg  [ROWS_W-1:0]    rows_s2;
    reg  [STRIDE_W-1:0]  stride_s2;
    reg  [DIM_W-1:0]     dim_s2;
    reg  [FMT_W-1:0]     fmt_s2;
    reg  [MODE_W-1:0]    mode_s2;
    reg                  idx64_s2;
    reg                  off64_s2;
    reg                  out_bf16_s2;
    reg                  update_s2;
    reg                  adagrad_s2;
    reg  [FP_W-1:0]      lr_s2;
    reg  [FP_W-1:0]      eps_s2;
    reg  [COUNT_W-1:0]   bags_s2;
    reg  [COUNT_W-1:0]   indices_s2;
    reg  [ADDR_W-1:0]    index_addr_s2;
    reg  [ADDR_W-1:0]    offset_addr_s2;
    reg  [ADDR_W-1:0]    weight_addr_s2;
    reg  [ADDR_W-1:0]    out_addr_s2;
    reg  [COOKIE_W-1:0]  cookie_s2;
    reg  [IDX_LEN_W-1:0] idx_len_s2;
    reg  [OFF_LEN_W-1:0] off_len_s2;
    reg  [W_LEN_W-1:0]   w_len_s2;
    reg  [PROD_W-1:0]    out_prod_s2;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s2 <= 1'b0;
        end else if (advance) begin
            valid_s2 <= valid_s1;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            jslot_s2       <= jslot_s1;
            domain_s2      <= domain_s1;
            slot_s2        <= slot_field;
            cacheable_s2   <= slot_cacheable;
            phase_s2       <= phase_s1;
            oob_fault_s2   <= oob_fault_s1;
            err_s2         <= err_s1;
            bad_slot_s2    <= bad_slot;
            bad_field_s2   <= bad_field;
            bad_count_s2   <= bad_count;
            bad_align_s2   <= bad_align;
            desc_addr_s2   <= desc_addr;
            cpl_addr_s2    <= cpl_addr;
            row_base_s2    <= slot_base;
            rows_s2        <= slot_rows;
            stride_s2      <= slot_stride;
            dim_s2         <= dim;
            fmt_s2         <= slot_fmt;
            mode_s2        <= mode;
            idx64_s2       <= idx64;
            off64_s2       <= off64;
            out_bf16_s2    <= out_bf16;
            update_s2      <= update;
            adagrad_s2     <= update && adagrad;
            lr_s2          <= lr;
            eps_s2         <= eps;
            bags_s2        <= bags;
            indices_s2     <= indices;
            index_addr_s2  <= index_addr[ADDR_W-1:0];
            offset_addr_s2 <= offset_addr[ADDR_W-1:0];
            weight_addr_s2 <= weight_addr[ADDR_W-1:0];
            out_addr_s2    <= out_addr[ADDR_W-1:0];
            cookie_s2      <= cookie;
            idx_len_s2     <= idx_len;
            off_len_s2     <= off_len;
            w_len_s2       <= w_len;
            out_prod_s2    <= out_prod;
        end
    end

    // ------------------------------------------------------------------
    // Stage 2: range and window ends

    // OUT_BF16 is refused in an update job, so its gradient range is FP32 here
    wire [OUT_LEN_W-1:0] out_len = out_bf16_s2 ? {1'b0, out_prod_s2, 1'b0} : {out_prod_s2, 2'b00};
    wire [ADDR_W-1:0]    win0_base = regs_w_base[{domain_s2, 1'b0}*ADDR_W +: ADDR_W];
    wire [ADDR_W-1:0]    win1_base = regs_w_base[{domain_s2, 1'b1}*ADDR_W +: ADDR_W];
    wire [ADDR_W-1:0]    win0_size = regs_w_size[{domain_s2, 1'b0}*ADDR_W +: ADDR_W];
    wire [ADDR_W-1:0]    win1_size = regs_w_size[{domain_s2, 1'b1}*ADDR_W +: ADDR_W];

    reg                  valid_s3;
    reg  [JSLOT_W-1:0]   jslot_s3;
    reg  [DOMAIN_W-1:0]  domain_s3;
    reg  [SLOT_W-1:0]    slot_s3;
    reg                  cacheable_s3;
    reg                  phase_s3;
    reg                  oob_fault_s3;
    reg                  err_s3;
    reg                  bad_slot_s3;
    reg                  bad_field_s3;
    reg                  bad_count_s3;
    reg                  bad_align_s3;
    reg  [ADDR_W-1:0]    desc_addr_s3;
    reg  [ADDR_W-1:0]    cpl_addr_s3;
    reg  [ADDR_W-1:0]    row_base_s3;
    reg  [ROWS_W-1:0]    rows_s3;
    reg  [STRIDE_W-1:0]  stride_s3;
    reg  [DIM_W-1:0]     dim_s3;
    reg  [FMT_W-1:0]     fmt_s3;
    reg  [MODE_W-1:0]    mode_s3;
    reg                  idx64_s3;
    reg                  off64_s3;
    reg                  out_bf16_s3;
    reg                  update_s3;
    reg                  adagrad_s3;
    reg  [FP_W-1:0]      lr_s3;
    reg  [FP_W-1:0]      eps_s3;
    reg  [COUNT_W-1:0]   bags_s3;
    reg  [COUNT_W-1:0]   indices_s3;
    reg  [ADDR_W-1:0]    index_addr_s3;
    reg  [ADDR_W-1:0]    offset_addr_s3;
    reg  [ADDR_W-1:0]    weight_addr_s3;
    reg  [ADDR_W-1:0]    out_addr_s3;
    reg  [COOKIE_W-1:0]  cookie_s3;
    reg  [END_W-1:0]     idx_end_s3;
    reg  [END_W-1:0]     off_end_s3;
    reg  [END_W-1:0]     w_end_s3;
    reg  [END_W-1:0]     out_end_s3;
    reg  [END_W-1:0]     win0_start_s3;
    reg  [END_W-1:0]     win0_end_s3;
    reg  [END_W-1:0]     win1_start_s3;
    reg  [END_W-1:0]     win1_end_s3;

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            valid_s3 <= 1'b0;
        end else if (advance) begin
            valid_s3 <= valid_s2;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            jslot_s3       <= jslot_s2;
            domain_s3      <= domain_s2;
            slot_s3        <= slot_s2;
            cacheable_s3   <= cacheable_s2;
            phase_s3       <= phase_s2;
            oob_fault_s3   <= oob_fault_s2;
            err_s3         <= err_s2;
            bad_slot_s3    <= bad_slot_s2;
            bad_field_s3   <= bad_field_s2;
            bad_count_s3   <= bad_count_s2;
            bad_align_s3   <= bad_align_s2;
            desc_addr_s3   <= desc_addr_s2;
            cpl_addr_s3    <= cpl_addr_s2;
            row_base_s3    <= row_base_s2;
            rows_s3        <= rows_s2;
            stride_s3      <= stride_s2;
            dim_s3         <= dim_s2;
            fmt_s3         <= fmt_s2;
            mode_s3        <= mode_s2;
            idx64_s3       <= idx64_s2;
            off64_s3       <= off64_s2;
            out_bf16_s3    <= out_bf16_s2;
            update_s3      <= update_s2;
            adagrad_s3     <= adagrad_s2;
            lr_s3          <= lr_s2;
            eps_s3         <= eps_s2;
            bags_s3        <= bags_s2;
            indices_s3     <= indices_s2;
            index_addr_s3  <= index_addr_s2;
            offset_addr_s3 <= offset_addr_s2;
            weight_addr_s3 <= weight_addr_s2;
            out_addr_s3    <= out_addr_s2;
            cookie_s3      <= cookie_s2;
            idx_end_s3     <= {1'b0, index_addr_s2} + {{(END_W-IDX_LEN_W){1'b0}}, idx_len_s2};
            off_end_s3     <= {1'b0, offset_addr_s2} + {{(END_W-OFF_LEN_W){1'b0}}, off_len_s2};
            w_end_s3       <= {1'b0, weight_addr_s2} + {{(END_W-W_LEN_W){1'b0}}, w_len_s2};
            out_end_s3     <= {1'b0, out_addr_s2} + {{(END_W-OUT_LEN_W){1'b0}}, out_len};
            win0_start_s3  <= {1'b0, win0_base};
            win0_end_s3    <= {1'b0, win0_base} + {1'b0, win0_size};
            win1_start_s3  <= {1'b0, win1_base};
            win1_end_s3    <= {1'b0, win1_base} + {1'b0, win1_size};
        end
    end

    // ------------------------------------------------------------------
    // Stage 3: window compares and the code

    wire [END_W-1:0] idx_start = {1'b0, index_addr_s3};
    wire [END_W-1:0] off_start = {1'b0, offset_addr_s3};
    wire [END_W-1:0] w_start   = {1'b0, weight_addr_s3};
    wire [END_W-1:0] out_start = {1'b0, out_addr_s3};

    wire idx_in  = ((idx_start >= win0_start_s3) && (idx_end_s3 <= win0_end_s3)) ||
                   ((idx_start >= win1_start_s3) && (idx_end_s3 <= win1_end_s3));
    wire off_in  = ((off_start >= win0_start_s3) && (off_end_s3 <= win0_end_s3)) ||
                   ((off_start >= win1_start_s3) && (off_end_s3 <= win1_end_s3));
    wire w_in    = ((w_start >= win0_start_s3) && (w_end_s3 <= win0_end_s3)) ||
                   ((w_start >= win1_start_s3) && (w_end_s3 <= win1_end_s3));
    wire out_in  = ((out_start >= win0_start_s3) && (out_end_s3 <= win0_end_s3)) ||
                   ((out_start >= win1_start_s3) && (out_end_s3 <= win1_end_s3));
    wire has_idx = indices_s3 != {COUNT_W{1'b0}};
    wire bad_range = (has_idx && !idx_in) || !off_in ||
                     ((mode_s3 == MODE_WSUM) && has_idx && !w_in) || !out_in;

    reg [CODE_W-1:0] code;

    always @* begin
        if (err_s3) begin
            code = CODE_DESC_READ;
        end else if (bad_slot_s3) begin
            code = CODE_BAD_SLOT;
        end else if (bad_field_s3) begin
            code = CODE_BAD_FIELD;
        end else if (bad_count_s3) begin
            code = CODE_BAD_COUNT;
        end else if (bad_align_s3) begin
            code = CODE_BAD_ALIGN;
        end else if (bad_range) begin
            code = CODE_BAD_RANGE;
        end else begin
            code = CODE_OK;
        end
    end

    // Job broadcast
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            dfetch_job_valid <= 1'b0;
        end else if (advance) begin
            dfetch_job_valid <= valid_s3;
        end
    end

    always @(posedge clk) begin
        if (advance) begin
            dfetch_job_jslot       <= jslot_s3;
            dfetch_job_domain      <= domain_s3;
            dfetch_job_slot        <= slot_s3;
            dfetch_job_cacheable   <= cacheable_s3 && (code == CODE_OK);
            dfetch_job_code        <= code;
            dfetch_job_detail      <= (code == CODE_OK) ? {DETAIL_W{1'b0}}
                                                        : {{(DETAIL_W-ADDR_W){1'b0}}, desc_addr_s3};
            dfetch_job_row_base    <= row_base_s3;
            dfetch_job_rows        <= rows_s3;
            dfetch_job_stride      <= stride_s3;
            dfetch_job_dim         <= dim_s3;
            dfetch_job_fmt         <= fmt_s3;
            dfetch_job_mode        <= mode_s3;
            dfetch_job_idx64       <= idx64_s3;
            dfetch_job_off64       <= off64_s3;
            dfetch_job_oob_fault   <= oob_fault_s3;
            dfetch_job_num_bags    <= bags_s3;
            dfetch_job_num_indices <= indices_s3;
            dfetch_job_index_addr  <= index_addr_s3;
            dfetch_job_offset_addr <= offset_addr_s3;
            dfetch_job_weight_addr <= weight_addr_s3;
            dfetch_job_out_addr    <= out_addr_s3;
            dfetch_job_out_bf16    <= out_bf16_s3;
            dfetch_job_cookie      <= cookie_s3;
            dfetch_job_cpl_addr    <= cpl_addr_s3;
            dfetch_job_phase       <= phase_s3;
            dfetch_job_update      <= update_s3;
            dfetch_job_adagrad     <= adagrad_s3;
            dfetch_job_lr          <= lr_s3;
            dfetch_job_eps         <= eps_s3;
        end
    end

endmodule
