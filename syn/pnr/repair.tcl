# ============================================================================
# repair.tcl : room for hold buffers in timing repair
# ============================================================================
# The 50 ps clock uncertainty also applies to hold, so most register-to-register
# paths without logic between them need a delay buffer. That can take more
# buffers than the flow's limit of 20 % of the instances, so the limit is raised
# for the repair calls of the clock-tree and global-route steps.
if {[info commands sir_repair_timing] eq ""} {
  rename repair_timing sir_repair_timing
  proc repair_timing {args} {
    sir_repair_timing -max_buffer_percent $::env(SIR_MAX_BUFFER_PERCENT) {*}$args
  }
}
