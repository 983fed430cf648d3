// emp_defs.vh at the reduced size of the emp_rob proofs. It holds only the
// names that emp_rob and its property module use.

// Two domains, two queues of one job slot each, four tags and rows of up to
// three lines. With four reorder lines a freed line is taken again within ten
// cycles, which the full 512 never reach in a bounded run. The row meta keeps
// only the fields that emp_rob reads, in narrow widths. Data is one bit.

// Counts
localparam NUM_DOMAINS    = 2;
localparam DOMAIN_W       = 1;
localparam SLOT_W         = 1;
localparam NUM_JSLOTS     = 2;
localparam JSLOT_W        = 1;
localparam NUM_QUEUES     = 2;
localparam QUEUE_W        = 1;
localparam JSEQ_W         = 0;

// Bus widths
localparam ADDR_W         = 8;
localparam LINE_BYTES     = 64;
localparam LINE_BITS      = 1;
localparam LINE_OFS_W     = 6;

// Read side resources
localparam NUM_TAGS       = 4;
localparam TAG_W          = 2;
localparam ROB_LINES      = 4;
localparam LINE_ID_W      = 2;
localparam LINE_CNT_W     = 3;
localparam MAX_ROW_LINES  = 3;
localparam ROW_LINES_W    = 2;
localparam BURST_BEATS_W  = 2;
localparam LINE_ADDR_W    = ADDR_W - LINE_OFS_W;
localparam MSHR_W         = 1;
localparam NUM_ENTS       = 4;
localparam ENT_W          = 2;

// Fields
localparam DIM_W          = 6;
localparam CODE_W         = 8;
localparam FP_W           = 32;
localparam FMT_W          = 2;
localparam FMT_FP32       = 2'd0;
localparam FMT_INT8       = 2'd3;

// Row stream item kinds
localparam KIND_W         = 3;
localparam KIND_ROW       = 3'd0;
localparam KIND_ZERO      = 3'd1;
localparam KIND_EMPTY     = 3'd2;
localparam KIND_FAULT     = 3'd3;
localparam KIND_END       = 3'd4;
localparam KIND_GRAD      = 3'd5;
localparam KIND_UPD       = 3'd6;
localparam CODE_ARRAY_READ = 8'h12;
localparam CODE_ROW_READ  = 8'h13;

// Row meta
localparam RM_KIND_LSB    = 0;
localparam RM_JSLOT_LSB   = RM_KIND_LSB + KIND_W;
localparam RM_DOMAIN_LSB  = RM_JSLOT_LSB + JSLOT_W;
localparam RM_PART_LSB    = RM_DOMAIN_LSB + DOMAIN_W;
localparam RM_FIRST_BIT   = RM_PART_LSB + 2;
localparam RM_DIM_LSB     = RM_FIRST_BIT + 1;
localparam RM_FMT_LSB     = RM_DIM_LSB + DIM_W;
localparam RM_SKIP_LSB    = RM_FMT_LSB + FMT_W;
localparam RM_NLINES_LSB  = RM_SKIP_LSB + 4;
localparam RM_CODE_LSB    = RM_NLINES_LSB + ROW_LINES_W;
localparam RM_CACHE_BIT   = RM_CODE_LSB + CODE_W;
localparam RM_SLOT_LSB    = RM_CACHE_BIT + 1;
localparam RM_UPD_BIT     = RM_SLOT_LSB + SLOT_W;
localparam RM_STATE_BIT   = RM_UPD_BIT + 1;
localparam RM_ENT_LSB     = RM_STATE_BIT + 1;
localparam RM_W           = RM_ENT_LSB + ENT_W;
