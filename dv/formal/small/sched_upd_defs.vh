// emp_defs.vh at the reduced size of the update table proof. It holds only
// the names that emp_sched_upd uses.

// Two domains, four entries and four row addresses (4-byte words of a 16-byte
// space), so two heads meet on one row and the table fills within a few
// grants.
localparam NUM_DOMAINS = 2;
localparam DOMAIN_W    = 1;
localparam ADDR_W      = 4;
localparam NUM_ENTS    = 4;
localparam ENT_W       = 2;
