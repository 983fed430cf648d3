# Lemma for adder_model.v: from any state, and with the operands known in one
# cycle only, the sum of emp_fp32_add is known four cycles later. Its flops
# start as X, so five cycles of the pipeline cover every state.
read_slang -Irtl/include --top adder_latency rtl/common/emp_fp32_add.v adder_latency.sv
hierarchy -top adder_latency
async2sync
opt_clean
xprop -required -assume-def-inputs
opt_clean
setundef -zero -init
sat -seq 5 -prove-asserts -verify
