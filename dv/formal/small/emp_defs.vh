// emp_defs.vh at the reduced size of the emp_rdq proofs. It holds only the
// names that emp_rdq and its property module use.

// Two sub-IDs per class instead of four bring the second burst on an ID two
// takes earlier. Two domains, four tags, bursts of up to three beats and
// one-bit data keep the induction small. The other values are as in
// rtl/include.

// Counts
localparam NUM_DOMAINS       = 2;
localparam DOMAIN_W          = 1;
localparam DSLOT_W           = 2;

// Bus widths
localparam ADDR_W            = 16;
localparam LINE_BITS         = 1;
localparam LINE_OFS_W        = 6;
localparam AXI_DATA_W        = 1;
localparam AXI_ID_W          = 3;
localparam AXI_SUB_W         = 2;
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
localparam STAGE_ID_W        = 4;
localparam MAX_ROW_LINES     = 3;
localparam MAX_CTL_BEATS     = 2;
localparam CTL_BEATS_W       = 3;
localparam BURST_BEATS_W     = 2;

// Read destinations
localparam DEST_W            = 1;
localparam DEST_DESC         = 1'b0;
