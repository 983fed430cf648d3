# Timing repair limits for layout

# Every unit input is buffered for hold at the slow corner, because the
# external delay counts from the ideal clock edge while our flops see the
# clock tree's insertion delay. The resizer stops at hold buffers of 20% of
# the instances, which a unit with many inputs and little logic passes
# (emp_abort needs about 80 buffers on 400 instances), so we lift the limit.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
