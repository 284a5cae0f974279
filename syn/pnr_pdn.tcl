# =============================================================================
# pnr_pdn.tcl : supply grid of a piece that holds blocks
# =============================================================================

# The grid reaches one layer above the highest supply pin of any macro and
# drops a via onto each macro's pins from there. A leaf block has its pins
# on M5 and a block holding leaves on M6, so the top layer of a piece is
# M6 or M7 (PNR_TOP_LAYER) and becomes its own pin layer.

# -----------------------------------------------------------------------------
# Nets
# -----------------------------------------------------------------------------
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# -----------------------------------------------------------------------------
# Highest supply pin layer of every macro master
# -----------------------------------------------------------------------------
proc supply_level {master} {
  set level 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getRoutingLevel] > $level} {
          set level [$layer getRoutingLevel]
        }
      }
    }
  }
  return $level
}

set top $::env(PNR_TOP_LAYER)
set masters [dict create]
foreach inst [find_macros] {
  set master [$inst getMaster]
  set level [supply_level $master]
  if {$level < 4 || $level >= $top} {
    utl::error ORD 9001 "macro [$master getName] has supply pins on level $level, grid top M$top"
  }
  dict set masters [$master getName] $level
}

# -----------------------------------------------------------------------------
# Standard cell rails and stripes
# -----------------------------------------------------------------------------
set stripes {
  M5 {-width 0.12  -spacing 0.072 -pitch 2.16 -offset 1.50}
  M6 {-width 0.288 -spacing 0.096 -pitch 4.32 -offset 1.504}
  M7 {-width 0.288 -spacing 0.096 -pitch 8.64 -offset 2.048}
}

define_pdn_grid -name {top} -voltage_domains {CORE} -pins "M$top"
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
for {set level 5} {$level <= $top} {incr level} {
  add_pdn_stripe -grid {top} -layer "M$level" {*}[dict get $stripes "M$level"]
}

add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
for {set level 5} {$level < $top} {incr level} {
  add_pdn_connect -grid {top} -layers [list "M$level" "M[expr {$level + 1}]"]
}

# -----------------------------------------------------------------------------
# Macro grids, one per pin layer
# -----------------------------------------------------------------------------
# Register files have their pins on M4 and blocks on M5 or M6. Each group
# is joined from the stripe layer just above its pins.
foreach level [lsort -unique [dict values $masters]] {
  set cells [dict keys [dict filter $masters value $level]]
  define_pdn_grid -macro -cells $cells -halo {2 2 2 2} -voltage_domains {CORE} \
    -name "macros_M$level"
  add_pdn_connect -grid "macros_M$level" -layers [list "M$level" "M[expr {$level + 1}]"]
}
