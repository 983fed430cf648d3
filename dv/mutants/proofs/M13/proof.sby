# Base case: every matched signal is equal in the reset cycle. pick_last is
# only read together with queue_any, and a granted queue always has a stream
# to take, so the default is never seen.
[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang -Iinc --top emp_idx_fill emp_rr_arb.v ram_blackbox.v emp_idx_buf.v emp_idx_fill.v
rename emp_idx_fill gold
read_slang -Iinc --top emp_idx_fill emp_rr_arb.v ram_blackbox.v emp_idx_buf.v gate.v
rename emp_idx_fill gate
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
rtl/units/emp_idx_fill.v
ram_blackbox.v
gate.v
miter.sv
blacklist
