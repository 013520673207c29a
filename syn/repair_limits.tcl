# HOLD BUFFER LIMIT
# Repairs in this step may add buffers up to JNP_MAX_BUFFER_PERCENT of the cells instead of the default 20%.
if {[info procs repair_timing_flow] eq ""} {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper {args} {
    repair_timing_flow {*}$args -max_buffer_percent $::env(JNP_MAX_BUFFER_PERCENT)
  }
}
