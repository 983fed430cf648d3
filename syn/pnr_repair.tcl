# Timing repair limits for layout

# The resizer stops adding hold buffers at 20% of the instances. We lift the
# limit, so that a small unit with many inputs and little logic is not left
# with hold violations.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
