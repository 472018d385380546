# =============================================================================
# synth_sta.tcl : timing and crossing report of the synthesis netlist
# =============================================================================

foreach name {RESULTS OUT_DIR PDK_ROOT SDC_FILE TOP} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "synth_sta: $name is not set"
    exit 1
  }
}

source [file join [file dirname [info script]] paths.tcl]
source [file join [file dirname [info script]] crossings.tcl]

set top     $::env(TOP)
set out_dir $::env(OUT_DIR)
set libs    $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# The SRAM macros are characterized at -55 C for the fast corner
define_corners slow fast
foreach {corner stdcell sram} {
  slow  slow_1p08V_125C  slow_1p08V_125C
  fast  fast_1p32V_m40C  fast_1p32V_m55C
} {
  read_liberty -corner $corner $libs/sg13g2_stdcell/lib/sg13g2_stdcell_$stdcell.lib
  foreach lib [glob $libs/sg13g2_sram/lib/*_$sram.lib] {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(RESULTS)/1_synth.odb
set block [ord::get_db_block]
if {$block eq "NULL" || [$block getName] ne $top} {
  puts "synth_sta: $::env(RESULTS)/1_synth.odb holds no design $top"
  exit 1
}
read_sdc $::env(SDC_FILE)
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
define_classes

proc write_units {summary units repaired} {
  puts $summary "cells per unit: synthesized cells, flops, buffers, SRAM macros, cells after repair"
  foreach unit [lsort [dict keys $units]] {
    set after [expr {[dict exists $repaired $unit] ? [dict get $repaired $unit cells] : 0}]
    puts $summary [format "  %-20s  %8d  %6d  %6d  %3d  %8d" $unit [dict get $units $unit cells] \
      [dict get $units $unit flops] [dict get $units $unit buffers] [dict get $units $unit srams] $after]
  }
  puts $summary ""
}

# -----------------------------------------------------------------------------
# Synthesized netlist
# -----------------------------------------------------------------------------
set raw_counts [count_cells]
set raw_units  [count_units]
set raw_slack  [worst_slack -corner slow -max]

set raw_summary [open $out_dir/$top.synth.txt w]
puts $raw_summary "$top as synthesized: slow corner 1.08 V 125 C, ideal clocks, Liberty default wire load"
puts $raw_summary ""
report_classes $raw_summary slow
report_endpoints $raw_summary slow 10
close $raw_summary
report_check_types -max_fanout -violators > $out_dir/$top.fanout.txt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/$top.synth_paths.txt

# -----------------------------------------------------------------------------
# Buffered netlist
# -----------------------------------------------------------------------------
# A net that leaves a module still drives its whole fanout, because each
# module was buffered on its own (the correlator's lane shift enable reaches
# 514 pins from one inverter). The buffers are therefore dropped and every
# net over the Liberty limits gets a new tree, as the flow does before
# placement. No cell is resized for timing.
remove_buffers
source [file join [file dirname [info script]] .. sram_buffers.tcl]
repair_design -pre_placement -cap_margin $::env(CAP_MARGIN)
set counts [count_cells]
set units  [count_units]

set summary [open $out_dir/$top.sta.txt w]
puts $summary "$top: slow corner 1.08 V 125 C and fast corner 1.32 V -40 C, ideal clocks,"
puts $summary "Liberty default wire load, pre-layout"
puts $summary "netlist $::env(RESULTS)/1_synth.odb"
puts $summary ""
puts $summary [format "cells            %d synthesized, %d after repair" \
  [dict get $raw_counts cells] [dict get $counts cells]]
puts $summary [format "flops            %d" [dict get $raw_counts flops]]
puts $summary [format "srams            %d" [dict get $raw_counts srams]]
puts $summary [format "buffers          %d synthesized, %d after repair" \
  [dict get $raw_counts buffers] [dict get $counts buffers]]
puts $summary [format "slack            %.3f synthesized, %.3f slow and %.3f fast after repair" \
  $raw_slack [worst_slack -corner slow -max] [worst_slack -corner fast -max]]
puts $summary ""

write_units $summary $raw_units $units
report_classes $summary slow
report_classes $summary fast
report_endpoints $summary slow 20
close $summary

set failures [write_figures $out_dir/$top.figures.txt {slow fast}]
set crossing_failures [check_crossings $out_dir/$top.crossings.txt]

# -----------------------------------------------------------------------------
# Full reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/$top.paths.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/$top.hold_paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/$top.drv.txt
check_setup -verbose > $out_dir/$top.check.txt
puts "worst slack synthesized [format %.3f $raw_slack]"
puts "figure failures $failures"
puts "crossing failures $crossing_failures"
