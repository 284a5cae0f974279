# =============================================================================
# pnr_hold.tcl : hold repair with a larger buffer budget
# =============================================================================

# Port paths are timed against the ideal clock, while the flops that take
# them see the whole clock insertion delay. Each registered input then needs
# hold buffers, more than the flow's default budget of 20% of the instances
# in a unit whose inputs go straight to flops.
if {[info procs repair_timing_helper_flow] eq ""} {
  rename repair_timing_helper repair_timing_helper_flow
  proc repair_timing_helper {args} {
    repair_timing_helper_flow {*}$args -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT)
  }
}
