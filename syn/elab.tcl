# =============================================================================
# elab.tcl : read the whole design and check its structure
# =============================================================================

set sources [list]
set fh [open rtl/osd.f r]
foreach line [split [read $fh] "\n"] {
  if {[string length [string trim $line]] > 0} {
    lappend sources [string trim $line]
  }
}
close $fh

yosys read_slang -I rtl {*}$sources --top osd_top
yosys hierarchy -check -top osd_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -noinit -mapped
