# =============================================================================
# pnr_pdn.tcl : supply grid of a block or of a piece holding blocks
# =============================================================================

# Signals route up to M7 in every piece, so a block's abstract blocks M1 to
# M7 across its whole area. Its supply pins are therefore stripes on the
# layer above its own routing, and the parent joins them from one layer
# higher: a leaf block has its pins on M7, a block holding leaves on M8,
# and the top grid of a piece reaches PNR_TOP_LAYER.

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
    utl::error ORD 9001 "macro [$master getName] has supply pins on M$level, grid top M$top"
  }
  dict set masters [$master getName] $level
}

# -----------------------------------------------------------------------------
# Standard cell rails and stripes
# -----------------------------------------------------------------------------
# M5 and M6 follow the platform grid. The upper stripes stay narrow enough
# for single cuts.
set stripes {
  M5 {-width 0.12  -spacing 0.072 -pitch 5.4  -offset 0.300}
  M6 {-width 0.288 -spacing 0.096 -pitch 5.4  -offset 0.513}
  M7 {-width 0.288 -spacing 0.096 -pitch 10.8 -offset 1.024}
  M8 {-width 0.48  -spacing 0.08  -pitch 10.8 -offset 1.236}
  M9 {-width 0.48  -spacing 0.08  -pitch 10.8 -offset 1.236}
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
# Register files have their pins on M4, blocks on M7 or M8. Each group is
# joined from the stripe layer just above its pins.
foreach level [lsort -unique [dict values $masters]] {
  set cells [dict keys [dict filter $masters value $level]]
  define_pdn_grid -macro -cells $cells -halo {2 2 2 2} -voltage_domains {CORE} \
    -name "macros_M$level"
  add_pdn_connect -grid "macros_M$level" -layers [list "M$level" "M[expr {$level + 1}]"]
}
