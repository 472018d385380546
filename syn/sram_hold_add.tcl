# =============================================================================
# sram_hold_add.tcl : extra hold target at SRAM clock pins for repair
# =============================================================================

# Detailed routing shortens the register clock tree more than the separate
# tree of each SRAM, which the global-route parasitics do not show. In
# mnm_trkeng that cost 0.58 ns of hold slack at the context RAM inputs after
# repair had passed them. Repair after global routing therefore aims this
# much above the hold margin at every SRAM clock pin. sram_hold_remove.tcl
# takes it off again before the SDC is written, so the final checks see the
# SDC of syn/constraint.sdc alone.
set ::sram_hold_extra 0.6

set ::sram_clock_pins {}
foreach cell [get_cells -hierarchical *] {
  if {[string match "RM_IHPSG13_*" [get_property $cell ref_name]]} {
    foreach name {A_CLK B_CLK} {
      set pin [get_pins -quiet [get_full_name $cell]/$name]
      if {[llength $pin] != 0} {
        lappend ::sram_clock_pins $pin
      }
    }
  }
}
if {[llength $::sram_clock_pins] != 0} {
  set_clock_uncertainty -hold $::sram_hold_extra $::sram_clock_pins
}
puts "sram_hold_add: [llength $::sram_clock_pins] SRAM clock pins at $::sram_hold_extra ns"
