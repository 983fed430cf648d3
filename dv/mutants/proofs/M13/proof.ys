# Induction step: the change is combinational, so one cycle is enough. Cells
# that are alike in both copies are merged first, which leaves free_valid.
# The staging RAM is a black box that equiv_make turns into one instance
# shared by both copies, with its inputs matched.
read_slang -Irtl/include --top emp_idx_fill rtl/common/emp_rr_arb.v ram_blackbox.v rtl/units/emp_idx_buf.v rtl/units/emp_idx_fill.v
rename emp_idx_fill gold
read_slang -Irtl/include --top emp_idx_fill rtl/common/emp_rr_arb.v ram_blackbox.v rtl/units/emp_idx_buf.v gate.v
rename emp_idx_fill gate
flatten gold gate
memory_map
opt_clean
async2sync
equiv_make -blacklist blacklist gold gate equiv
delete equiv/t:emp_ram_1r1w
hierarchy -top equiv
opt_merge
opt_clean
equiv_simple
equiv_status -assert
