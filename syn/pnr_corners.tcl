# =============================================================================
# pnr_corners.tcl : routed nets, cells and slack per corner after layout
# =============================================================================

# Run by the flow after its final report, with the routed design and its
# extracted parasitics loaded. The report is read by scripts/pnr_report.py.

set fh [open $::env(REPORTS_DIR)/6_osd_corners.rpt w]
set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Routed signal nets
# -----------------------------------------------------------------------------
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $fh "signal_nets        $signal_nets"
puts $fh "routed_nets        $routed_nets"

# -----------------------------------------------------------------------------
# Cells and area, physical-only cells left out
# -----------------------------------------------------------------------------
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE" && ![$master isFiller]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $fh "cells              $cells"
puts $fh "cell_area_um2      [format %.1f $cell_area]"
puts $fh "macros             $macros"
puts $fh "macro_area_um2     [format %.1f $macro_area]"

# -----------------------------------------------------------------------------
# Supply nets, 1 when every shape and pin of the net is connected
# -----------------------------------------------------------------------------
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} connected]} {
    set connected 0
  }
  puts $fh "supply_$net         [expr {$connected ? 1 : 0}]"
}

# -----------------------------------------------------------------------------
# Worst setup and hold slack per corner, in ps
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $fh "setup_ws_$corner        [format %.1f [sta::worst_slack -corner $corner -max]]"
  puts $fh "hold_ws_$corner         [format %.1f [sta::worst_slack -corner $corner -min]]"
}
close $fh
