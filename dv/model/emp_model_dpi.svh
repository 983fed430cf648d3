// DPI-C entry points of the transaction-level reference model.
// The model is untimed: a TAIL write runs the newly posted jobs of an enabled
// queue at once against the model's own copy of memory.

// Back to reset values, memory image all zero, log empty, no error regions
import "DPI-C" function void emp_model_reset();

// Memory image, eight little-endian bytes at an 8-byte aligned address
import "DPI-C" function void emp_model_mem_write(input longint unsigned addr,
                                                 input longint unsigned data);
import "DPI-C" function longint unsigned emp_model_mem_read(input longint unsigned addr);

// Error regions: every read (write) beat whose 64-byte line overlaps
// [base, base + size) answers resp (2 SLVERR, 3 DECERR, 0 removes the region).
// A write beat answered with an error is not performed.
import "DPI-C" function void emp_model_set_read_error(input longint unsigned base,
                                                      input longint unsigned size,
                                                      input int unsigned resp);
import "DPI-C" function void emp_model_set_write_error(input longint unsigned base,
                                                       input longint unsigned size,
                                                       input int unsigned resp);

// Read error region that answers only reads issued for queues of one domain
import "DPI-C" function void emp_model_set_read_error_domain(input longint unsigned base,
                                                             input longint unsigned size,
                                                             input int unsigned resp,
                                                             input int domain);

// The next update job that queue q runs stops before its first position whose index entry is
// at or past entry, as an abort there would, and completes ABORTED with that position's
// entry as ENTRY, or with ENTRY 0 when entry is 0. A negative entry clears the stop.
import "DPI-C" function void emp_model_set_abort_entry(input int q, input longint entry);

// Register access. The return value of a write is the expected PSLVERR, taking
// every queue as idle unless enabled. CACHE_INVAL reads as zero, because the
// model has no cache and so nothing pending.
import "DPI-C" function int emp_model_apb_write(input int unsigned addr,
                                                input int unsigned data,
                                                input int unsigned strb,
                                                input int unsigned prot);
import "DPI-C" function int unsigned emp_model_apb_read(input int unsigned addr);

// Predicted error log entries, oldest first, in the model's completion order
import "DPI-C" function int emp_model_log_count();
import "DPI-C" function void emp_model_log_get(input int idx,
                                               output int unsigned info,
                                               output longint unsigned cookie,
                                               output longint unsigned detail);

// Every log entry since reset in the same order, kept even when the log was full
import "DPI-C" function int emp_model_history_count();
import "DPI-C" function void emp_model_history_get(input int idx,
                                                   output int unsigned info,
                                                   output longint unsigned cookie,
                                                   output longint unsigned detail);

// Job n (counted from 0 since the queue was last enabled) of queue q as the
// model ran it. bag_bytes is dim times the output element size, and zero for an
// update job, whose bag is its ENTRY.
import "DPI-C" function int emp_model_job(input int unsigned q,
                                          input int unsigned n,
                                          output longint unsigned cpl_addr,
                                          output longint unsigned out_addr,
                                          output int unsigned bag_bytes,
                                          output int unsigned num_bags,
                                          output int unsigned code,
                                          output int unsigned bag);
