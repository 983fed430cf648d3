# Base case of proof.ys, as deep as its step
[options]
mode bmc
depth 2

[engines]
smtbmc yices

[script]
read_slang -Iinc --top emp_fp32_recip emp_fp32_recip.v
rename emp_fp32_recip gold
read_slang -Iinc --top emp_fp32_recip gate.v
rename emp_fp32_recip gate
proc
memory_map
splitnets
splitcells
opt_clean -purge
equiv_make -make_assert gold gate equiv
read_verilog -sv miter.sv
hierarchy -top miter
proc
flatten
setundef -undriven -anyseq
setundef -zero -init
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/common/emp_fp32_recip.v
gate.v
miter.sv
