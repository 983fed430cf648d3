# The original and the mutated emp_red are joined into one design by
# equiv_make and merged wherever they agree. Only the two through_valid flops
# stay apart, and the net they drive is X in any cycle they differ. xprop
# carries that X through the joined design, and the proof requires every
# output and every RAM port value the RAM acts on to be known. proof.ys proves
# the adder property that adder_model.v relies on.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -Iinc --top emp_red ram_model.v adder_model.v emp_fifo.v emp_fp32_mul.v emp_red_max.v emp_red_fin.v emp_red_lanes.v emp_red.v
rename emp_red gold
read_slang -Iinc --top emp_red ram_model.v adder_model.v emp_fifo.v emp_fp32_mul.v emp_red_max.v emp_red_fin.v gate.v emp_red.v
rename emp_red gate
memory_map
async2sync

# Both copies get the same values for X constants and out-of-range selects.
# Dropping keep lets the copies' bank and buffer port flops merge.
setattr -unset keep
setattr -unset keep w:*
opt_expr -mux_undef
setundef -zero
chtype -map $shiftx $shift

# Join
equiv_make gold gate equiv
hierarchy -top equiv
opt_merge
opt_merge
opt_clean
equiv_remove
techmap -map equiv_to_x.v t:$equiv

# RAM contents and adder results become free values shared by both copies
delete t:emp_ram_array t:emp_fp32_value
setundef -undriven -anyseq w:*
setundef -zero -init w:*
opt_clean

# X propagation, outputs split into value and X mask
xprop -split-outputs -required -assume-def-inputs
opt_expr
opt_clean

read_verilog -sv -Iinc miter_known.sv
hierarchy -top miter
proc
flatten
setundef -undriven -anyseq w:*
opt_clean

[files]
inc/emp_defs.vh rtl/include/emp_defs.vh
rtl/common/emp_fifo.v
rtl/common/emp_fp32_mul.v
rtl/units/emp_red_max.v
rtl/units/emp_red_fin.v
rtl/units/emp_red_lanes.v
rtl/units/emp_red.v
ram_model.v
adder_model.v
equiv_to_x.v
miter_known.sv
gate.v
