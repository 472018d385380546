# =============================================================================
# unit_sta.tcl : pre-placement buffering and setup report of one unit
# =============================================================================

foreach name {TOP OUT_DIR PDK_ROOT SDC_FILE} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "unit_sta: $name is not set"
    exit 1
  }
}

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
read_liberty $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $libs/sg13g2_sram/lib/*_slow_1p08V_125C.lib] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $::env(SDC_FILE)
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# -----------------------------------------------------------------------------
# Path summaries
# -----------------------------------------------------------------------------
# Depth counts the cells that a path passes through, launch flop excluded
proc path_depth {path} {
  set cells {}
  foreach point [lrange [get_property $path points] 1 end] {
    set name [get_full_name [get_property $point pin]]
    set slash [string last / $name]
    if {$slash > 0} {
      set cell [string range $name 0 [expr {$slash - 1}]]
      if {[lsearch -exact $cells $cell] < 0} {
        lappend cells $cell
      }
    }
  }
  return [expr {max([llength $cells] - 1, 0)}]
}

proc path_line {path} {
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  set clock [get_property $path endpoint_clock]
  set clock_name [expr {[llength $clock] == 0 ? "-" : [get_name $clock]}]
  return [format "%9.3f  %5d  %-9s  %s  ->  %s" \
    [get_property $path slack] [path_depth $path] $clock_name $start $end]
}

proc count_cells {} {
  set counts [dict create cells 0 flops 0 srams 0 buffers 0]
  foreach cell [get_cells *] {
    set ref [get_property $cell ref_name]
    dict incr counts cells
    if {[string match sg13g2_*df* $ref]} {
      dict incr counts flops
    } elseif {[string match RM_IHPSG13_* $ref]} {
      dict incr counts srams
    } elseif {[string match sg13g2_buf_* $ref]} {
      dict incr counts buffers
    }
  }
  return $counts
}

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
repair_design -pre_placement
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

# Worst setup slack per capture clock, with recovery and clock gating checks
# in groups of their own
puts $summary "worst setup slack per path group: slack (ns), depth, clock, start -> end"
set groups {}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
lappend groups asynchronous {gated clock}
foreach group $groups {
  set paths [find_timing_paths -path_delay max -group_path_count 1 -path_group [list $group]]
  if {[llength $paths] == 0} {
    puts $summary [format "  %-20s  no endpoint" $group]
  } else {
    puts $summary [format "  %-20s  %s" $group [path_line [lindex $paths 0]]]
  }
}
puts $summary ""

# Ports carry an assumed budget, so internal paths are listed apart
puts $summary "worst setup slack per path class: slack (ns), depth, clock, start -> end"
set launch  [all_registers -clock_pins]
set capture [all_registers -data_pins]
foreach {class from to} [list \
    "register to register" $launch $capture \
    "input to register" [all_inputs] $capture \
    "register to output" $launch [all_outputs] \
    "input to output" [all_inputs] [all_outputs]] {
  set paths {}
  if {[llength $from] != 0 && [llength $to] != 0} {
    set paths [find_timing_paths -path_delay max -from $from -to $to -sort_by_slack]
  }
  if {[llength $paths] == 0} {
    puts $summary [format "  %-20s  no path" $class]
  } else {
    puts $summary [format "  %-20s  %s" $class [path_line [lindex $paths 0]]]
  }
}
puts $summary ""

puts $summary "ten worst setup endpoints: slack (ns), depth, clock, start -> end"
set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack]
foreach path [lrange $paths 0 9] {
  puts $summary "  [path_line $path]"
}
close $summary

# -----------------------------------------------------------------------------
# Full reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $out_dir/$top.paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/$top.drv.txt
check_setup -verbose > $out_dir/$top.check.txt
puts "worst slack max [format %.3f [worst_slack -max]]"
