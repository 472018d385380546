# =============================================================================
# host_floorplan.tcl : ring RAM placement and pin keep-out
# =============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set halo  [lindex $::env(MACRO_PLACE_HALO) 1]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [[$inst getMaster] getHeight] $inst]
  }
}
if {[llength $macros] != 2} {
  error "host_floorplan: expected two macros, found [llength $macros]"
}

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# Both RAMs go in one row along the bottom of the core, pin edges up, the
# lower one in the corner so that it hides less of the left edge
set left   [expr {double([$core xMin]) / $dbu}]
set bottom [expr {double([$core yMin]) / $dbu}]
set placed {}
foreach entry [lsort -integer -index 0 $macros] {
  set macro [lindex $entry 1]
  place_macro -macro_name [$macro getName] -location [list $left $bottom] \
    -orientation R180
  lappend placed $macro
  set left [expr {double([[$macro getBBox] xMax]) / $dbu + $halo}]
}

# -----------------------------------------------------------------------------
# Halos
# -----------------------------------------------------------------------------
# The macro placer makes these blockages only for the macros that it places
foreach macro $placed {
  set box [$macro getBBox]
  odb::dbBlockage_create $block \
    [expr {max([$core xMin], [$box xMin] - $halo * $dbu)}] \
    [expr {max([$core yMin], [$box yMin] - $halo * $dbu)}] \
    [expr {min([$core xMax], [$box xMax] + $halo * $dbu)}] \
    [expr {min([$core yMax], [$box yMax] + $halo * $dbu)}]
}

# -----------------------------------------------------------------------------
# Pin keep-out
# -----------------------------------------------------------------------------
# The RAMs block Metal2 to Metal4, so a pin on the bottom edge behind the
# row or on the left edge beside the corner RAM could leave only around a
# RAM end or on TopMetal1. No pin is placed there, up to one halo past the
# row.
set corner_box [[lindex $placed 0] getBBox]
set last_box   [[lindex $placed end] getBBox]
set keep_right [expr {double([$last_box xMax]) / $dbu + $halo}]
set keep_top   [expr {double([$corner_box yMax]) / $dbu + $halo}]
exclude_io_pin_region -region bottom:0-$keep_right
exclude_io_pin_region -region left:0-$keep_top
