[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include rtl/units/emp_idx_out.v rtl/common/emp_rr_arb.v emp_idx_out_fv.sv --top emp_idx_out_fv
prep -top emp_idx_out_fv

[files]
rtl/units/emp_idx_out.v ../../rtl/units/emp_idx_out.v
rtl/common/emp_rr_arb.v ../../rtl/common/emp_rr_arb.v
rtl/include/emp_defs.vh ../../rtl/include/emp_defs.vh
emp_idx_out_fv.sv
