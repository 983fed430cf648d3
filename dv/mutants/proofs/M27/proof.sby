# err_r2 is only read while valid_r2 is set, and the response that sets
# valid_r2 loads err_r2 in the same cycle. The three job RAMs are black boxes
# that equiv_make merges into single instances shared by both copies.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -Iinc --top emp_wr_jobs emp_rr_arb.v ram_blackbox.v emp_wr_jobs.v
rename emp_wr_jobs gold
read_slang -Iinc --top emp_wr_jobs emp_rr_arb.v ram_blackbox.v gate.v
rename emp_wr_jobs gate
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
rtl/units/emp_wr_jobs.v
ram_blackbox.v
gate.v
miter.sv
blacklist
