# =============================================================================
# pnr_hold.tcl : hold repair with a larger buffer budget
# =============================================================================

# Short flop-to-flop paths need buffers for the 50 ps hold uncertainty, and
# paths from input ports for the part of the clock insertion delay that the
# virtual port clock does not carry. Together they took more than the
# flow's default budget of 20% of the instances.
if {[info procs repair_timing_helper_flow] eq ""} {
  rename repair_timing_helper repair_timing_helper_flow
  proc repair_timing_helper {args} {
    repair_timing_helper_flow {*}$args -max_buffer_percent $::env(PNR_HOLD_BUFFER_PERCENT)
  }
}
