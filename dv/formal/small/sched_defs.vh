// emp_defs.vh at the reduced size of the emp_sched_acct proofs. It holds only
// the names that the property module uses.

// Two domains and rows of up to three lines. The job sets the counter width,
// the total and the cost of a control read.
localparam NUM_DOMAINS   = 2;
localparam DOMAIN_W      = 1;
localparam MAX_ROW_LINES = 3;
localparam ROW_LINES_W   = 2;
localparam ROB_LINES     = 8;
localparam LINE_CNT_W    = 4;
