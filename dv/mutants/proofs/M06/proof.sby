# abort_settle only counts while the stop is up, and the stop is low out of reset
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -Iinc --top emp_abort emp_abort.v
rename emp_abort gold
read_slang -Iinc --top emp_abort gate.v
rename emp_abort gate
flatten gold gate
memory_map
opt_clean
equiv_make -make_assert -blacklist blacklist gold gate equiv
read_verilog -sv miter.sv
hierarchy -top miter
proc
flatten
setundef -undriven -anyseq
setundef -zero -init
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/units/emp_abort.v
gate.v
miter.sv
blacklist
