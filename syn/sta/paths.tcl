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
# Setup summaries
# -----------------------------------------------------------------------------
# Paths are sorted into classes by path groups, which one timing search
# fills. A query with the register pins as -from and -to lists instead
# searches again for every class and takes far longer on the full block.
# Recovery and clock gating checks keep groups of their own.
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

proc report_classes {summary} {
  global path_classes
  puts $summary "worst setup slack per path class: slack (ns), depth, clock, start -> end"
  set groups $path_classes
  foreach clock [all_clocks] {
    lappend groups [get_name $clock] "other [get_name $clock]"
  }
  lappend groups asynchronous "recovery" {gated clock} "clock gating"
  foreach {group title} $groups {
    set paths [find_timing_paths -path_delay max -group_path_count 1 -path_group [list $group]]
    if {[llength $paths] == 0} {
      puts $summary [format "  %-20s  no path" $title]
    } else {
      puts $summary [format "  %-20s  %s" $title [path_line [lindex $paths 0]]]
    }
  }
  puts $summary ""
}

proc report_endpoints {summary count} {
  puts $summary "$count worst setup endpoints: slack (ns), depth, clock, start -> end"
  set paths [find_timing_paths -path_delay max -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack]
  foreach path [lrange $paths 0 [expr {$count - 1}]] {
    puts $summary "  [path_line $path]"
  }
  puts $summary ""
}
