# =============================================================================
# sta.tcl : OpenSTA setup and hold report of a netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Load
# -----------------------------------------------------------------------------
# A unit is timed from its netlist and leaves a timing model. The top is the
# glue netlist of osd_top with every unit read as its model.
set out  $::env(SYN_OUT)
set unit $::env(SYN_UNIT)
foreach lib [concat $::env(SYN_LIBS) $::env(SYN_MACRO_LIBS) $::env(SYN_MODELS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $unit
read_sdc $::env(SYN_SDC)
set_load 3.898 [all_outputs]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# The reset net is unbuffered before placement, so recovery and removal are
# left to the layout run. Paths through ports get their own groups, so the
# clock group holds the paths between registers and RAM macros.
set sta_recovery_removal_checks_enabled 0
set inputs [delete_from_list [all_inputs] [get_ports clk]]
group_path -name in2out -from $inputs -to [all_outputs]
group_path -name in2reg -from $inputs
group_path -name reg2out -to [all_outputs]

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/setup_paths.txt
report_checks -path_delay max -path_group clk -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/setup_reg2reg.txt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -digits 1 \
  > $out/hold_paths.txt
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
  -format end > $out/setup_failing_endpoints.txt

set fh [open $out/timing.txt w]
puts $fh "all_endpoints_worst_setup_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $fh "all_endpoints_worst_hold_slack  [sta::format_time [sta::worst_slack_cmd min] 1]"
puts $fh "all_endpoints_total_neg_slack   [sta::format_time [sta::total_negative_slack_cmd max] 1]"
close $fh

# -----------------------------------------------------------------------------
# Timing model of a unit for the top
# -----------------------------------------------------------------------------
if {$::env(SYN_MODELS) eq ""} {
  write_timing_model -library_name $unit -cell_name $unit $out/model.lib
}
