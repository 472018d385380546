# =============================================================================
# sram_hold_remove.tcl : drop the repair hold target at SRAM clock pins
# =============================================================================

if {[info exists ::sram_clock_pins] && [llength $::sram_clock_pins] != 0} {
  unset_clock_uncertainty -hold $::sram_clock_pins
}
puts "sram_hold_remove: SRAM clock pins back to the SDC"
