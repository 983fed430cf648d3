`verilator_config
// Each waiver names the file and the reason.

// PPROT bits 2:1 are ignored by the register block
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/emp_regs_apb.v" -match "*'apb_pprot'*"
// The register block takes only the queue from a completion's job slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/emp_regs.v" -match "*'wr_cpl_jslot'*"

// emp_rob: the line address drops the byte offset, because skip in the meta
// already gives the row start inside the first line
lint_off -rule UNUSEDSIGNAL -file "*/emp_rob_alloc.v" -match "*'sched_row_addr'[5:0]*"
// emp_rob: every push into the burst, cache read, row and output queues has
// its room reserved a cycle ahead, so the queues' in_ready is not needed
lint_off -rule UNUSEDSIGNAL -file "*/emp_rob_alloc.v" -match "*_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/emp_rob_release.v" -match "*_in_ready'*"
// emp_rob: the release pick is brought out for the bound checker and proof
lint_off -rule UNUSEDSIGNAL -file "*/emp_rob.v" -match "*'sel_*'*"

// emp_idx_out: product bits at and above 2^48 fall outside the row address
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_out.v" -match "*'s1_prod_hi'[35:32]*"
// emp_idx_out: the line count only needs the sum above the byte offset
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_out.v" -match "*'s2_line_sum'[5:0]*"
// emp_idx_setup: entries are 4-byte aligned, and a line count needs only the
// low bits of the last line number
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_setup.v" -match "*'s2_start'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_setup.v" -match "*'s2_end'[47:29,1:0]*"

// Shared include files declare every count and field of the block, and each
// unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/emp_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/emp_regmap.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/emp_idx_defs.vh" -match "*"


// emp_cache: the read queue and the fill queue have their room checked from
// the count a cycle ahead, and the fill queue holds each MSHR at most once
lint_off -rule UNUSEDSIGNAL -file "*/emp_cache.v" -match "*'rdq_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/emp_cache_mshr.v" -match "*'rq_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/emp_cache_mshr.v" -match "*'rq_count'*"
// emp_cache_sweep: the slot number of the offer is kept for the bound checker
lint_off -rule UNUSEDSIGNAL -file "*/emp_cache_sweep.v" -match "*'slot'*"

// emp_regs: PREADY is the synchronized reset gated by the slot register
// wait state, so the synchronizer output also drives the APB handshake as data.
// An access held through reset must complete in the first cycle after it.
lint_off -rule SYNCASYNCNET -file "*rtl/common/emp_rst_sync.v" -match "*'emp_top.u_rst_sync.sync'*"
