# =============================================================================
# elab.tcl : read the whole design and check its structure
# =============================================================================
# ELAB_TOP names the top module and ELAB_FLAT set to 1 flattens it first, so
# loops that cross module boundaries are found too.

set top $::env(ELAB_TOP)
set flat $::env(ELAB_FLAT)

set sources [list]
set fh [open rtl/osd.f r]
foreach line [split [read $fh] "\n"] {
  if {[string length [string trim $line]] > 0} {
    lappend sources [string trim $line]
  }
}
close $fh
if {$top ne "osd_top"} {
  lappend sources syn/$top.sv
}

# Read and elaborate
yosys read_slang -I rtl {*}$sources --top $top
yosys hierarchy -check -top $top
yosys proc

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# No combinational loop, undriven or multiply driven net
if {$flat} {
  yosys flatten
}
yosys opt_clean
yosys check -assert -noinit
