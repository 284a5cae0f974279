# =============================================================================
# sta.tcl : OpenSTA setup and hold report of a netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------
set out $::env(SYN_OUT)
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
if {[info exists ::env(SYN_NETLISTS)]} {
  foreach netlist $::env(SYN_NETLISTS) {
    read_verilog $netlist
  }
}
link_design $::env(SYN_UNIT)
read_sdc $::env(SYN_SDC)
set_load 3.898 [all_outputs]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# The reset net is unbuffered before placement, so recovery and removal are
# left to the layout run and only data pins and outputs are checked here.
set sta_recovery_removal_checks_enabled 0
set endpoints [concat [all_registers -data_pins] [all_outputs]]

report_checks -path_delay max -to $endpoints -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $out/setup_paths.txt
report_checks -path_delay min -to $endpoints -group_path_count 5 \
  -endpoint_path_count 1 -digits 1 > $out/hold_paths.txt
report_checks -path_delay max -to $endpoints -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1 -format end > $out/setup_failing_endpoints.txt

set fh [open $out/timing.txt w]
puts $fh "all_endpoints_worst_setup_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $fh "all_endpoints_worst_hold_slack  [sta::format_time [sta::worst_slack_cmd min] 1]"
puts $fh "all_endpoints_total_neg_slack   [sta::format_time [sta::total_negative_slack_cmd max] 1]"
close $fh
