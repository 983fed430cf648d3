`verilator_config
// Each waiver names the file and the reason.

// PPROT bits 2:1 are ignored by the register block
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/emp_regs_apb.v" -match "*'apb_pprot'*"
// The register block takes only the queue from a completion's job slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/units/emp_regs.v" -match "*'wr_cpl_jslot'*"

// emp_rob: the line address drops the byte offset, because skip in the meta
// already gives the row start inside the first line
lint_off -rule UNUSEDSIGNAL -file "*/emp_rob.v" -match "*'sched_row_addr'[5:0]*"
// emp_rob: every push into the burst, row and output queues has its room
// reserved a cycle ahead, so the queues' in_ready is not needed
lint_off -rule UNUSEDSIGNAL -file "*/emp_rob.v" -match "*_in_ready'*"

// emp_idx_out: product bits at and above 2^48 fall outside the row address
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_out.v" -match "*'s1_prod_hi'[35:32]*"
// emp_idx_out: the line count only needs the sum above the byte offset
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_out.v" -match "*'s2_line_sum'[5:0]*"
// emp_idx_setup: entries are 4-byte aligned, and a line count needs only the
// low bits of the last line number
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_setup.v" -match "*'s1_start'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/emp_idx_setup.v" -match "*'s1_last'[47:29,5:0]*"

// Shared include files declare every count and field of the block, and each
// unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*/emp_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/emp_regmap.vh" -match "*"

// The row cache is not built yet, so way masks, invalidation pulses, array
// read room and the job's slot fields have no consumer
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/emp_top.v" -match "*'regs_d_way_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/emp_top.v" -match "*'regs_s_inval'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/emp_top.v" -match "*'sched_idx_room'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/emp_top.v" -match "*'dfetch_job_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/emp_top.v" -match "*'dfetch_job_cacheable'*"

// emp_regs: PREADY is the synchronized reset gated by the SLOT_CFG wait
// state, so the synchronizer output also drives the APB handshake as data.
// An access held through reset must complete in the first cycle after it.
lint_off -rule SYNCASYNCNET -file "*rtl/common/emp_rst_sync.v" -match "*'emp_top.u_rst_sync.sync'*"
