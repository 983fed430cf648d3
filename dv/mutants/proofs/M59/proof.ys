# Induction step. Bit 24 of rem_s2, the only bit the mutant changes, is
# dropped by the shift into the first divider stage and has no reader, so
# splitting nets and purging leaves the same logic in both copies.
read_slang -Irtl/include --top emp_fp32_recip rtl/common/emp_fp32_recip.v
rename emp_fp32_recip gold
read_slang -Irtl/include --top emp_fp32_recip gate.v
rename emp_fp32_recip gate
proc
memory_map
splitnets
splitcells
opt_clean -purge
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
