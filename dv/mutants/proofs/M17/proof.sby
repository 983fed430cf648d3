# Bounded: every matched signal is equal for the first cycles after reset,
# with the slave keeping the AXI read response rule. id_head is only read
# for a busy ID, and the first burst on an idle ID loads it.
[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -Iinc --top emp_rdq emp_rdq.v
rename emp_rdq gold
read_slang -Iinc --top emp_rdq gate.v
rename emp_rdq gate
flatten gold gate
memory_map
opt_clean
equiv_make -make_assert -blacklist blacklist gold gate equiv
read_verilog -sv -formal axi_miter.sv
hierarchy -top axi_miter
proc
flatten
setundef -undriven -anyseq
setundef -zero -init
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/units/emp_rdq.v
gate.v
axi_miter.sv
blacklist
