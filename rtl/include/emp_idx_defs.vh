// emp_idx internal widths, stream numbers and job record layouts.
// Included inside every emp_idx module body after emp_defs.vh.

// Array streams of a queue
localparam STREAMS = 3;
localparam NUM_STREAMS = NUM_QUEUES * STREAMS;
localparam STREAM_W = 2;
localparam [STREAM_W-1:0] S_OFF = 2'd0;
localparam [STREAM_W-1:0] S_IDX = 2'd1;
localparam [STREAM_W-1:0] S_WGT = 2'd2;

// Job pointers count jobs modulo 8, so four jobs in flight are told from none
localparam JPTR_W = JSEQ_W + 1;

// Offsets are kept as 25 bits, every value past 2^24 - 1 saturating at 2^24
localparam OFS_W = COUNT_W + 1;
localparam LADDR_W = ADDR_W - LINE_OFS_W;
localparam LINES_W = 23;
localparam ENTRY_W = 4;
localparam VALUE_W = 64;

// Staging rings inside a queue's 16 lines. The index ring is 12 lines, or 8
// when the queue runs weighted sum and the weight ring takes the last 4.
localparam RING_W = 4;
localparam USE_W = 5;
localparam [USE_W-1:0] OFF_LINES = 5'd4;
localparam [USE_W-1:0] IDX_LINES = 5'd12;
localparam [USE_W-1:0] IDX_LINES_WSUM = 5'd8;
localparam [USE_W-1:0] WGT_LINES = 5'd4;
localparam [RING_W-1:0] OFF_BASE = 4'd0;
localparam [RING_W-1:0] IDX_BASE = 4'd4;
localparam [RING_W-1:0] WGT_BASE = 4'd12;

// Entry groups read from one staging line per cycle, and entry buffers
localparam GROUP = 2;
localparam GROUP_W = 2;
localparam ENTRY_DEPTH = 6;
localparam ENTRY_CNT_W = 3;
localparam OFF_ENTRY_W = JSEQ_W + 1 + ADDR_W;
localparam IX_ENTRY_W = JSEQ_W + 2 + VALUE_W;
localparam WT_ENTRY_W = JSEQ_W + 1 + ADDR_W;

// Bag records from the splitter to the walker
localparam BAG_DEPTH = 16;
localparam BAG_PTR_W = 4;
localparam BREC_W = 2;
localparam [BREC_W-1:0] BREC_BAG = 2'd0;
localparam [BREC_W-1:0] BREC_READ = 2'd1;
localparam [BREC_W-1:0] BREC_BOUNDS = 2'd2;
// An update job's first record carries offsets[0] in its length field
localparam [BREC_W-1:0] BREC_START = 2'd3;
localparam BAG_ENTRY_W = JSEQ_W + BREC_W + LEN_W + FP_W;
localparam RECIP_LATENCY = 27;
localparam RECIP_TAG_W = QUEUE_W + BAG_PTR_W;

// Array record, read by the stream setup
localparam ARR_OADDR_LSB = 0;
localparam ARR_IADDR_LSB = ARR_OADDR_LSB + ADDR_W;
localparam ARR_WADDR_LSB = ARR_IADDR_LSB + ADDR_W;
localparam ARR_BAGS_LSB = ARR_WADDR_LSB + ADDR_W;
localparam ARR_NIDX_LSB = ARR_BAGS_LSB + COUNT_W;
localparam ARR_IDX64_BIT = ARR_NIDX_LSB + COUNT_W;
localparam ARR_OFF64_BIT = ARR_IDX64_BIT + 1;
localparam ARR_MODE_LSB = ARR_OFF64_BIT + 1;
localparam ARR_BAD_BIT = ARR_MODE_LSB + MODE_W;
localparam ARR_W = ARR_BAD_BIT + 1;

// Walk record, read by the walker
localparam WALK_DOMAIN_LSB = 0;
localparam WALK_CODE_LSB = WALK_DOMAIN_LSB + DOMAIN_W;
localparam WALK_DETAIL_LSB = WALK_CODE_LSB + CODE_W;
localparam WALK_BASE_LSB = WALK_DETAIL_LSB + DETAIL_W;
localparam WALK_STRIDE_LSB = WALK_BASE_LSB + ADDR_W;
localparam WALK_DIM_LSB = WALK_STRIDE_LSB + STRIDE_W;
localparam WALK_FMT_LSB = WALK_DIM_LSB + DIM_W;
localparam WALK_MODE_LSB = WALK_FMT_LSB + FMT_W;
localparam WALK_OOB_BIT = WALK_MODE_LSB + MODE_W;
localparam WALK_BAGS_LSB = WALK_OOB_BIT + 1;
localparam WALK_SLOT_LSB = WALK_BAGS_LSB + COUNT_W;
localparam WALK_CACHE_BIT = WALK_SLOT_LSB + SLOT_W;
localparam WALK_UPD_BIT = WALK_CACHE_BIT + 1;
localparam WALK_STATE_BIT = WALK_UPD_BIT + 1;
localparam WALK_GRAD_LSB = WALK_STATE_BIT + 1;
localparam WALK_W = WALK_GRAD_LSB + ADDR_W;
