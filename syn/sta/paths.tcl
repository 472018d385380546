# =============================================================================
# paths.tcl : path summaries and cell counts for the timing reports
# =============================================================================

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

# Leaf cells from the database, so that a hierarchical netlist counts alike
proc cell_kind {master} {
  if {[string match sg13g2_*df* $master]} {
    return flops
  } elseif {[string match RM_IHPSG13_* $master]} {
    return srams
  } elseif {[string match sg13g2_buf_* $master]} {
    return buffers
  }
  return other
}

proc count_cells {} {
  set counts [dict create cells 0 flops 0 srams 0 buffers 0 other 0]
  foreach inst [[ord::get_db_block] getInsts] {
    dict incr counts cells
    dict incr counts [cell_kind [[$inst getMaster] getName]]
  }
  return $counts
}

# Per instance below the top, named by the first level of the cell name.
# Cells of the top level itself are listed as "(top)".
proc count_units {} {
  set units [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    set unit "(top)"
    regexp {^([^/.]+)[/.]} [$inst getName] -> unit
    if {![dict exists $units $unit]} {
      dict set units $unit [dict create cells 0 flops 0 srams 0 buffers 0 other 0]
    }
    dict with units $unit {
      incr cells
      incr [cell_kind [[$inst getMaster] getName]]
    }
  }
  return $units
}

# -----------------------------------------------------------------------------
# Path classes
# -----------------------------------------------------------------------------
# Paths are sorted into classes by path groups, which one timing search
# fills. A query with the register pins as -from and -to lists instead
# searches again for every class and takes far longer on the full block.
# Recovery, removal and clock gating checks keep groups of their own.
set path_classes {
  reg_to_reg  "register to register"
  in_to_reg   "input to register"
  reg_to_out  "register to output"
  in_to_out   "input to output"
}

# The register data pins include the asynchronous resets, whose recovery
# checks are kept apart
proc define_classes {} {
  set data {}
  foreach pin [all_registers -data_pins] {
    if {![regexp {/(RESET_B|SET_B)$} [get_full_name $pin]]} {
      lappend data $pin
    }
  }
  group_path -name reg_to_reg -from [all_registers] -to $data
  group_path -name in_to_reg -from [all_inputs] -to $data
  group_path -name reg_to_out -from [all_registers] -to [all_outputs]
  group_path -name in_to_out -from [all_inputs] -to [all_outputs]
}

proc report_classes {summary corner} {
  global path_classes
  puts $summary "worst slack per path class at the $corner corner: slack (ns), depth, clock, start -> end"
  set groups {}
  foreach {group title} $path_classes {
    lappend groups $group $title max
  }
  foreach clock [all_clocks] {
    lappend groups [get_name $clock] "other [get_name $clock]" max
  }
  lappend groups asynchronous recovery max asynchronous removal min {gated clock} "clock gating" max
  foreach {group title delay} $groups {
    set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
      -path_group [list $group]]
    if {[llength $paths] == 0} {
      puts $summary [format "  %-20s  no path" $title]
    } else {
      puts $summary [format "  %-20s  %s" $title [path_line [lindex $paths 0]]]
    }
  }
  puts $summary ""
}

proc report_endpoints {summary corner count} {
  puts $summary "$count worst setup endpoints at the $corner corner: slack (ns), depth, clock, start -> end"
  set paths [find_timing_paths -corner $corner -path_delay max -group_path_count $count \
    -endpoint_path_count 1 -sort_by_slack]
  foreach path [lrange $paths 0 [expr {$count - 1}]] {
    puts $summary "  [path_line $path]"
  }
  puts $summary ""
}

# -----------------------------------------------------------------------------
# Pass and fail figures
# -----------------------------------------------------------------------------
# Worst slack of one check at one corner, or none where no path is timed
proc worst_path_slack {corner delay args} {
  set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.3f [get_property [lindex $paths 0] slack]]
}

# Hold and removal are written but never fail, because before layout the
# clocks are ideal and the tree that sets both is missing. A missing figure
# fails, except that a unit is meant to have no input to output path.
set figure_checks {
  setup       max  {}                          fail
  hold        min  {}                          report
  recovery    max  {-path_group asynchronous}  fail
  removal     min  {-path_group asynchronous}  report
  in_to_reg   max  {-path_group in_to_reg}     fail
  reg_to_out  max  {-path_group reg_to_out}    fail
  in_to_out   max  {-path_group in_to_out}     fail_or_none
}

# One line per corner and check, then the failures and their count. The
# shell scripts pass a run only when the count line reads zero.
proc write_figures {file_name corners} {
  global figure_checks
  set figures [open $file_name w]
  set failures {}
  foreach corner $corners {
    foreach {check delay options rule} $figure_checks {
      set slack [worst_path_slack $corner $delay {*}$options]
      puts $figures [format "%-24s %8s" ${corner}_${check}_slack $slack]
      if {$slack eq "none"} {
        if {$rule ne "fail_or_none"} {
          lappend failures "$corner $check slack missing, no path timed"
        }
      } elseif {$slack < 0 && $rule ne "report"} {
        lappend failures "$corner $check slack $slack ns"
      }
    }
  }
  foreach failure $failures {
    puts $figures "FAIL $failure"
  }
  puts $figures "figure_failures [llength $failures]"
  close $figures
  return [llength $failures]
}

# -----------------------------------------------------------------------------
# Feedthroughs
# -----------------------------------------------------------------------------
proc port_bus {name} {
  regsub {\[[0-9]+\]$} $name {} bus
  return $bus
}

# Every input port in the combinational fanin of an output port, per bus pair,
# with the worst setup slack of the pair at the given corner. A pair that no
# timing path covers (a false path) is given as untimed. An output driven by
# a constant is its own startpoint and is left out.
proc write_feedthroughs {file_name corner} {
  set pairs [dict create]
  foreach output [all_outputs] {
    foreach start [get_fanin -to $output -flat -startpoints_only] {
      if {![get_property $start is_port] || [get_property $start direction] ne "input"} {
        continue
      }
      set key [list [port_bus [get_full_name $start]] [port_bus [get_full_name $output]]]
      dict lappend pairs $key [list $start $output]
    }
  }

  set handle [open $file_name w]
  puts $handle "input -> output: bit pairs, worst setup slack (ns) at the $corner corner"
  foreach key [lsort [dict keys $pairs]] {
    set bits [dict get $pairs $key]
    set paths [find_timing_paths -corner $corner -path_delay max -group_path_count 1 \
      -sort_by_slack -from [lmap bit $bits {lindex $bit 0}] -to [lmap bit $bits {lindex $bit 1}]]
    set slack untimed
    if {[llength $paths] != 0} {
      set slack [format %.3f [get_property [lindex $paths 0] slack]]
    }
    puts $handle [format "  %-32s -> %-32s %5d  %s" {*}$key [llength $bits] $slack]
  }
  if {[dict size $pairs] == 0} {
    puts $handle "  none"
  }
  close $handle
  return [dict size $pairs]
}
