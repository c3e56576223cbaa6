# ============================================================================
# repair.tcl : room for hold buffers in timing repair
# ============================================================================
# The 50 ps clock uncertainty also applies to hold, so most register-to-register
# paths without logic between them need a delay buffer. That can take more
# buffers than the flow's limit of 20 % of the instances, so the limit is raised
# for the repair calls of the clock-tree and global-route steps.
#
# Repair stops with an error when it reaches the limit, which is at most 100 %.
# A run with hold-critical macros can need more (fe_ctx_hb), so repair is then
# started once more, with the limit taken from the grown instance count.
if {[info commands sir_repair_timing] eq ""} {
  rename repair_timing sir_repair_timing
  proc repair_timing {args} {
    set limit [list -max_buffer_percent $::env(SIR_MAX_BUFFER_PERCENT)]
    if {[catch {sir_repair_timing {*}$limit {*}$args} message options]} {
      if {![string match "*RSZ-0060*" $message] && ![string match "*Max buffer count*" $message]} {
        return -options $options $message
      }
      puts "repair: buffer limit reached, repair started once more"
      sir_repair_timing {*}$limit {*}$args
    }
  }
}
