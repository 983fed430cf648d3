[tasks]
fill prove
fill_cover fill cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang rtl/units/emp_idx_buf.v emp_idx_buf_fv.sv --top emp_idx_buf_fv -G DEPTH=6 -G CNT_W=3 -G PUSH_MAX=2 -G PUSH_W=2
prep -top emp_idx_buf_fv

[files]
rtl/units/emp_idx_buf.v ../../rtl/units/emp_idx_buf.v
emp_idx_buf_fv.sv
