// emp_defs.vh at the reduced size of the emp_rdq proofs. It holds only the
// names that emp_rdq and its property module use.

// Two domains, four tags and one-bit data keep the induction small. Each
// domain keeps its eight sub-IDs, and burst lengths and staging lines are as
// in rtl/include.

// Counts
localparam NUM_DOMAINS       = 2;
localparam DOMAIN_W          = 1;
localparam DSLOT_W           = 5;

// Bus widths
localparam ADDR_W            = 16;
localparam LINE_BITS         = 1;
localparam LINE_OFS_W        = 6;
localparam AXI_DATA_W        = 1;
localparam AXI_ID_W          = 4;
localparam AXI_SUB_W         = 3;
localparam AXI_LEN_W         = 8;
localparam AXI_SIZE_64B      = 3'd6;
localparam AXI_BURST_INCR    = 2'b01;
localparam AXI_RESP_SLVERR   = 2'b10;
localparam AXI_RESP_DECERR   = 2'b11;
localparam AXI_CACHE_DEFAULT = 4'b0011;
localparam AXI_PROT_DEFAULT  = 3'b000;

// Read side resources
localparam NUM_TAGS          = 4;
localparam TAG_W             = 2;
localparam STAGE_ID_W        = 8;
localparam MAX_ROW_LINES     = 33;
localparam MAX_CTL_BEATS     = 4;
localparam CTL_BEATS_W       = 3;
localparam BURST_BEATS_W     = 6;

// Read destinations
localparam DEST_W            = 1;
localparam DEST_DESC         = 1'b0;
