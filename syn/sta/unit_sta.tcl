# =============================================================================
# unit_sta.tcl : pre-placement buffering and timing report of one unit
# =============================================================================

foreach name {TOP OUT_DIR PDK_ROOT SDC_FILE} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "unit_sta: $name is not set"
    exit 1
  }
}

source [file join [file dirname [info script]] paths.tcl]

set top     $::env(TOP)
set out_dir $::env(OUT_DIR)
set libs    $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
read_lef $libs/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $libs/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [glob $libs/sg13g2_sram/lef/*.lef] {
  read_lef $lef
}
define_corners slow
read_liberty -corner slow $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $libs/sg13g2_sram/lib/*_slow_1p08V_125C.lib] {
  read_liberty -corner slow $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $::env(SDC_FILE)
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
define_classes

# -----------------------------------------------------------------------------
# Synthesized netlist
# -----------------------------------------------------------------------------
set raw_counts [count_cells]
set raw_slack  [worst_slack -max]
report_check_types -max_fanout -violators > $out_dir/$top.fanout.txt

# -----------------------------------------------------------------------------
# Buffered netlist
# -----------------------------------------------------------------------------
# The synthesis buffers are dropped, and every net over the Liberty fanout,
# slew and capacitance limits gets a new buffer tree, as the flow does around
# placement. ABC builds long buffer chains on wide selects in a flat netlist,
# and they would otherwise dominate the paths. No cell is resized for timing.
remove_buffers
source [file join [file dirname [info script]] .. sram_buffers.tcl]
repair_design -pre_placement -cap_margin $::env(CAP_MARGIN)
set counts [count_cells]

set summary [open $out_dir/$top.sta.txt w]
puts $summary "$top: slow corner 1.08 V 125 C, ideal clocks, Liberty default wire load, pre-layout"
puts $summary ""
puts $summary [format "cells            %d synthesized, %d after repair" \
  [dict get $raw_counts cells] [dict get $counts cells]]
puts $summary [format "flops            %d" [dict get $raw_counts flops]]
puts $summary [format "srams            %d" [dict get $raw_counts srams]]
puts $summary [format "buffers          %d synthesized, %d after repair" \
  [dict get $raw_counts buffers] [dict get $counts buffers]]
puts $summary [format "slack            %.3f synthesized, %.3f after repair" \
  $raw_slack [worst_slack -max]]
puts $summary ""

report_classes $summary slow
report_endpoints $summary slow 10
close $summary
set failures [write_figures $out_dir/$top.figures.txt slow]
set feedthroughs [write_feedthroughs $out_dir/$top.feedthrough.txt slow]

# -----------------------------------------------------------------------------
# Full reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/$top.paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/$top.drv.txt
check_setup -verbose > $out_dir/$top.check.txt
puts "feedthrough pairs $feedthroughs"
puts "figure failures $failures"
