# =============================================================================
# final_checks.tcl : sign-off figures of a routed unit
# =============================================================================

set report_file $::env(REPORTS_DIR)/6_mnm_checks.rpt
set report [open $report_file w]
set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "flops [llength [all_registers -edge_triggered]]"
puts $report "macros $macros"

set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set instance_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER" || [string match "*FILL*" [$master getName]]} {
    continue
  }
  set instance_area [expr {$instance_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report [format "core_area %.1f" $core_area]
puts $report [format "instance_area %.1f" $instance_area]
puts $report [format "utilization %.1f" [expr {100.0 * $instance_area / $core_area}]]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set slack [worst_slack -corner $corner $flag]
    puts $report [format "%s_%s_slack %.3f" $corner $check $slack]
  }
}

# Recovery and removal behind the reset ports, and the unit boundary on its
# own, each given as none where no path is timed
proc path_slack {corner delay args} {
  set paths [find_timing_paths -corner $corner -path_delay $delay \
    -group_path_count 1 -endpoint_path_count 1 {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.3f [get_property [lindex $paths 0] slack]]
}

foreach corner $::env(CORNERS) {
  puts $report "${corner}_recovery_slack [path_slack $corner max -path_group asynchronous]"
  puts $report "${corner}_removal_slack [path_slack $corner min -path_group asynchronous]"
  foreach {check delay} {setup max hold min} {
    puts $report "${corner}_input_${check}_slack [path_slack $corner $delay -from [all_inputs -no_clocks]]"
    puts $report "${corner}_output_${check}_slack [path_slack $corner $delay -to [all_outputs]]"
  }
}

# -----------------------------------------------------------------------------
# Electrical rules
# -----------------------------------------------------------------------------
puts $report "max_cap_violations [sta::max_capacitance_violation_count]"
puts $report "max_slew_violations [sta::max_slew_violation_count]"
report_check_types -max_capacitance -violators > $::env(REPORTS_DIR)/6_mnm_max_cap.rpt

close $report
puts "final_checks: written $report_file"
