// emp_defs.vh at the reduced size of the emp_cache proofs. It holds only the
// names that emp_cache and its property module use.

// Two domains with two slots each, two job slots, 8 reorder lines and 16
// line addresses over four sets of four ways. The ways stay at four, because
// the LRU order is written for four. Two MSHRs of two waiters each fill up
// within a few cycles, so the cover task reaches a full MSHR file and a full
// waiter list. Data is one bit. Rows times stride is four bits wider
// than an address, as at full size, so the extent arithmetic keeps its
// overflow cases.

// Counts
localparam NUM_DOMAINS  = 2;
localparam DOMAIN_W     = 1;
localparam SLOT_W       = 1;
localparam NUM_SLOTS    = 4;
localparam SLOT_ID_W    = 2;
localparam JSLOT_W      = 1;

// Bus widths
localparam ADDR_W       = 10;
localparam LINE_BYTES   = 64;
localparam LINE_BITS    = 1;
localparam LINE_OFS_W   = 6;

// Read side resources
localparam ROB_LINES    = 8;
localparam LINE_ID_W    = 3;

// Row cache
localparam LINE_ADDR_W  = ADDR_W - LINE_OFS_W;
localparam CACHE_WAYS   = 4;
localparam WAY_W        = 2;
localparam CACHE_SETS   = 4;
localparam SET_W        = 2;
localparam CACHE_TAG_W  = LINE_ADDR_W - SET_W;
localparam NUM_MSHRS    = 2;
localparam MSHR_W       = 1;
localparam MSHR_WAITERS = 2;
localparam WAITER_W     = 1;

// Table slot fields
localparam ROWS_W       = 7;
localparam STRIDE_W     = 7;
localparam DIM_W        = 4;

// Table formats
localparam FMT_W        = 2;
localparam FMT_FP32     = 2'd0;
localparam FMT_INT8     = 2'd3;
