# Bounded: every matched signal of emp_idx is equal for the first cycles
# after reset. The walker leaves setup_req set at the end of a walk, but run
# is low then and emp_idx_setup ignores the request until the next job load
# clears it. The job and staging RAMs are black boxes that equiv_make merges
# into single instances shared by both copies.
[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -Iinc --top emp_idx emp_rr_arb.v ram_blackbox.v emp_idx_buf.v emp_idx_setup.v emp_idx_fetch.v emp_idx_fill.v emp_idx_out.v emp_idx_walk.v emp_idx.v
rename emp_idx gold
read_slang -Iinc --top emp_idx emp_rr_arb.v ram_blackbox.v emp_idx_buf.v emp_idx_setup.v emp_idx_fetch.v emp_idx_fill.v emp_idx_out.v gate.v emp_idx.v
rename emp_idx gate
flatten gold gate
memory_map
opt_clean
equiv_make -make_assert -blacklist blacklist gold gate equiv
delete equiv/t:emp_ram_1r1w
read_verilog -sv miter.sv
hierarchy -top miter
proc
flatten
setundef -undriven -anyseq
setundef -zero -init
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/common/emp_rr_arb.v
rtl/units/emp_idx_buf.v
rtl/units/emp_idx_setup.v
rtl/units/emp_idx_fetch.v
rtl/units/emp_idx_fill.v
rtl/units/emp_idx_out.v
rtl/units/emp_idx_walk.v
rtl/units/emp_idx.v
ram_blackbox.v
gate.v
miter.sv
blacklist
