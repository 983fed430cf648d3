// Emplectite-EGR shared widths, counts, encodings and field layouts.
// Included inside every module body, so there is no include guard.

// Counts
// EMP_REDUCED gives the smaller counts at which the largest units are laid
// out, because at full size they do not fit this flow's layout runs.
`ifdef EMP_REDUCED
localparam NUM_QUEUES = 4;
localparam QUEUE_W = 2;
localparam NUM_DOMAINS = 2;
localparam DOMAIN_W = 1;
localparam NUM_SLOTS = 8;
localparam SLOT_ID_W = 3;
localparam NUM_WINDOWS = 4;
localparam NUM_JSLOTS = 16;
localparam JSLOT_W = 4;
localparam NUM_DSLOTS = 8;
localparam DSLOT_W = 3;
localparam NUM_TAGS = 64;
localparam TAG_W = 6;
localparam TAG_CNT_W = 7;
localparam ROB_LINES = 128;
localparam LINE_ID_W = 7;
localparam LINE_CNT_W = 8;
localparam STAGE_LINES = 64;
localparam STAGE_ID_W = 6;
localparam NUM_ENTS = 32;
localparam ENT_W = 5;
localparam ENT_CNT_W = 6;
`else
localparam NUM_QUEUES = 16;
localparam QUEUE_W = 4;
localparam NUM_DOMAINS = 8;
localparam DOMAIN_W = 3;
localparam NUM_SLOTS = 32;
localparam SLOT_ID_W = 5;
localparam NUM_WINDOWS = 16;
localparam NUM_JSLOTS = 64;
localparam JSLOT_W = 6;
localparam NUM_DSLOTS = 32;
localparam DSLOT_W = 5;
localparam NUM_TAGS = 256;
localparam TAG_W = 8;
localparam TAG_CNT_W = 9;
localparam ROB_LINES = 512;
localparam LINE_ID_W = 9;
localparam LINE_CNT_W = 10;
localparam STAGE_LINES = 256;
localparam STAGE_ID_W = 8;
localparam NUM_ENTS = 128;
localparam ENT_W = 7;
localparam ENT_CNT_W = 8;
`endif
localparam SLOTS_PER_DOMAIN = 4;
localparam SLOT_W = 2;
localparam WINDOWS_PER_DOMAIN = 2;
localparam JOBS_PER_QUEUE = 4;
localparam JSEQ_W = 2;
localparam DSLOTS_PER_QUEUE = 2;

// Bus widths
localparam ADDR_W = 48;
localparam LINE_BYTES = 64;
localparam LINE_BITS = 512;
localparam LINE_OFS_W = 6;
localparam AXI_DATA_W = 512;
localparam AXI_STRB_W = 64;
localparam AXI_SUB_W = 3;
localparam AXI_ID_W = DOMAIN_W + AXI_SUB_W;
localparam AXI_LEN_W = 8;
localparam AXI_SIZE_64B = 3'd6;
localparam AXI_BURST_INCR = 2'b01;
localparam AXI_RESP_OKAY = 2'b00;
localparam AXI_RESP_EXOKAY = 2'b01;
localparam AXI_RESP_SLVERR = 2'b10;
localparam AXI_RESP_DECERR = 2'b11;
localparam AXI_CACHE_DEFAULT = 4'b0011;
localparam AXI_PROT_DEFAULT = 3'b000;
localparam PAGE_OFS_W = 12;
localparam APB_ADDR_W = 16;
localparam APB_DATA_W = 32;

// Read side resources
localparam STAGE_LINES_PER_QUEUE = 16;
localparam MAX_ROW_LINES = 33;
localparam ROW_LINES_W = 6;
localparam MAX_CTL_BEATS = 4;
localparam CTL_BEATS_W = 3;
localparam BURST_BEATS_W = 6;
localparam MAX_REQ_TAGS = 2;
localparam QUANTUM_BYTES = 2112;
localparam WEIGHT_W = 8;
localparam DEFICIT_W = 20;

// Update jobs
localparam STATE_BYTES = 4;
localparam UPD_LANES = 16;
localparam UPD_GROUP_W = 5;
localparam UPD_GRAD_SLOTS = 2;
localparam UPD_ROOM_BURSTS = 2;
localparam FP16_QNAN = 16'h7E00;

// Row cache
localparam LINE_ADDR_W = ADDR_W - LINE_OFS_W;
localparam CACHE_WAYS = 4;
localparam WAY_W = 2;
localparam CACHE_SETS = 256;
localparam SET_W = 8;
localparam CACHE_TAG_W = LINE_ADDR_W - SET_W;
localparam NUM_MSHRS = 32;
localparam MSHR_W = 5;
localparam MSHR_WAITERS = 8;
localparam WAITER_W = 3;

// Table slot fields
localparam ROWS_W = 32;
localparam STRIDE_W = 20;
localparam DIM_W = 10;
localparam MIN_DIM = 8;
localparam MAX_DIM = 512;
localparam COUNT_W = 24;
localparam BAG_W = 24;
localparam LEN_W = 24;
localparam COOKIE_W = 64;
localparam DETAIL_W = 64;
localparam CODE_W = 8;
localparam RING_LOG2_W = 4;
localparam RING_PTR_W = 16;
localparam MIN_RING_LOG2 = 1;
localparam MAX_RING_LOG2 = 12;

// Datapath
localparam LANES = 32;
localparam FP_W = 32;
localparam CHUNK_W = 1024;
localparam CHUNKS_PER_ROW = 16;
localparam CHUNK_ID_W = 4;
localparam FIN_ELEMS = 8;
localparam FIN_W = 256;
localparam FIN_GROUP_W = 6;
localparam PARTIALS = 4;
localparam FP32_QNAN = 32'h7FC0_0000;
localparam BF16_QNAN = 16'h7FC0;

// Table formats
localparam FMT_W = 2;
localparam FMT_FP32 = 2'd0;
localparam FMT_FP16 = 2'd1;
localparam FMT_BF16 = 2'd2;
localparam FMT_INT8 = 2'd3;
localparam FMT_GRAD = FMT_FP32;

// Pooling modes
localparam MODE_W = 2;
localparam MODE_SUM = 2'd0;
localparam MODE_WSUM = 2'd1;
localparam MODE_MEAN = 2'd2;
localparam MODE_MAX = 2'd3;

// Row stream item kinds
localparam KIND_W = 3;
localparam KIND_ROW = 3'd0;
localparam KIND_ZERO = 3'd1;
localparam KIND_EMPTY = 3'd2;
localparam KIND_FAULT = 3'd3;
localparam KIND_END = 3'd4;
localparam KIND_GRAD = 3'd5;
localparam KIND_UPD = 3'd6;

// Read destinations
localparam DEST_W = 1;
localparam DEST_DESC = 1'b0;
localparam DEST_STAGE = 1'b1;

// Completion and log codes
localparam CODE_OK = 8'h00;
localparam CODE_DESC_READ = 8'h01;
localparam CODE_BAD_SLOT = 8'h02;
localparam CODE_BAD_FIELD = 8'h03;
localparam CODE_BAD_ALIGN = 8'h04;
localparam CODE_BAD_RANGE = 8'h05;
localparam CODE_BAD_COUNT = 8'h06;
localparam CODE_INDEX_OOB = 8'h10;
localparam CODE_BAD_OFFSETS = 8'h11;
localparam CODE_ARRAY_READ = 8'h12;
localparam CODE_ROW_READ = 8'h13;
localparam CODE_WRITE_ERR = 8'h14;
localparam CODE_ABORTED = 8'h20;

// Descriptor layout (byte offsets inside the 64-byte beat)
localparam DESC_CTRL_OFS = 0;
localparam DESC_NUM_BAGS_OFS = 4;
localparam DESC_NUM_IDX_OFS = 8;
localparam DESC_RSVD0_OFS = 12;
localparam DESC_INDEX_OFS = 16;
localparam DESC_OFFSET_OFS = 24;
localparam DESC_WEIGHT_OFS = 32;
localparam DESC_OUT_OFS = 40;
localparam DESC_COOKIE_OFS = 48;
localparam DESC_RSVD1_OFS = 56;
localparam DESC_CTRL_SLOT_LSB = 0;
localparam DESC_CTRL_MODE_LSB = 4;
localparam DESC_CTRL_IDX64_BIT = 8;
localparam DESC_CTRL_OFF64_BIT = 9;
localparam DESC_CTRL_OUTBF_BIT = 12;
localparam DESC_CTRL_UPDATE_BIT = 16;
localparam DESC_CTRL_ADAGRAD_BIT = 17;
localparam DESC_CTRL_RSVD_MASK = 32'hFFFC_ECCC;
localparam DESC_LR_OFS = DESC_RSVD0_OFS;
localparam DESC_EPS_OFS = DESC_RSVD1_OFS;
localparam DESC_RSVD2_OFS = 60;
localparam DESC_BYTES = 64;
localparam CPL_BYTES = 16;
localparam OUT_ALIGN_BYTES = 16;

// Row meta bus, carried from emp_idx to emp_red
localparam RM_KIND_LSB = 0;
localparam RM_JSLOT_LSB = RM_KIND_LSB + KIND_W;
localparam RM_DOMAIN_LSB = RM_JSLOT_LSB + JSLOT_W;
localparam RM_BAG_LSB = RM_DOMAIN_LSB + DOMAIN_W;
localparam RM_LEN_LSB = RM_BAG_LSB + BAG_W;
localparam RM_PART_LSB = RM_LEN_LSB + LEN_W;
localparam RM_FIRST_BIT = RM_PART_LSB + 2;
localparam RM_LAST_BIT = RM_FIRST_BIT + 1;
localparam RM_WEIGHT_LSB = RM_LAST_BIT + 1;
localparam RM_DIM_LSB = RM_WEIGHT_LSB + FP_W;
localparam RM_FMT_LSB = RM_DIM_LSB + DIM_W;
localparam RM_MODE_LSB = RM_FMT_LSB + FMT_W;
localparam RM_SKIP_LSB = RM_MODE_LSB + MODE_W;
localparam RM_NLINES_LSB = RM_SKIP_LSB + 4;
localparam RM_CODE_LSB = RM_NLINES_LSB + ROW_LINES_W;
localparam RM_DETAIL_LSB = RM_CODE_LSB + CODE_W;
localparam RM_CACHE_BIT = RM_DETAIL_LSB + DETAIL_W;
localparam RM_SLOT_LSB = RM_CACHE_BIT + 1;
localparam RM_UPD_BIT = RM_SLOT_LSB + SLOT_W;
localparam RM_STATE_BIT = RM_UPD_BIT + 1;
localparam RM_ENT_LSB = RM_STATE_BIT + 1;
localparam RM_W = RM_ENT_LSB + ENT_W;

// Items of an update job carry the index entry of their position in the len
// field, because the scale of a mean bag already rides in the weight field
localparam RM_ENTRY_LSB = RM_LEN_LSB;
localparam IDX_ENTRY_W = LEN_W;
