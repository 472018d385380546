# =============================================================================
# macro_pin_keepout.tcl : keep pins off die edges behind the macros
# =============================================================================

# The macros block Metal2 to Metal4, so a pin on the die edge behind a macro
# can only be reached around its ends or over it on Metal5 and TopMetal1. Every
# die edge that a macro halo comes within one halo of is kept free of pins
# along the halo, plus one halo past each end.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]
set core  [$block getCoreArea]
set halo  [expr {round($::env(MNM_MACRO_HALO) * $dbu)}]
set reach [expr {2 * $halo + [$core xMin] - [$die xMin]}]

set die_left   [$die xMin]
set die_bottom [$die yMin]
set die_right  [$die xMax]
set die_top    [$die yMax]

proc keepout_span {low high edge_low edge_high halo} {
  set from [expr {max($edge_low, $low - 2 * $halo)}]
  set to   [expr {min($edge_high, $high + 2 * $halo)}]
  return [list $from $to]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box    [$inst getBBox]
  set left   [$box xMin]
  set bottom [$box yMin]
  set right  [$box xMax]
  set top    [$box yMax]

  set regions {}
  if {$left - $die_left <= $reach} {
    lappend regions left [keepout_span $bottom $top $die_bottom $die_top $halo]
  }
  if {$die_right - $right <= $reach} {
    lappend regions right [keepout_span $bottom $top $die_bottom $die_top $halo]
  }
  if {$bottom - $die_bottom <= $reach} {
    lappend regions bottom [keepout_span $left $right $die_left $die_right $halo]
  }
  if {$die_top - $top <= $reach} {
    lappend regions top [keepout_span $left $right $die_left $die_right $halo]
  }

  foreach {edge span} $regions {
    lassign $span from to
    set from_um [expr {double($from) / $dbu}]
    set to_um   [expr {double($to) / $dbu}]
    puts [format "macro_pin_keepout: %s %s %.1f-%.1f um" [$inst getName] $edge $from_um $to_um]
    exclude_io_pin_region -region $edge:$from_um-$to_um
  }
}
