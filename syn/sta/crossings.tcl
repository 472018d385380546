# =============================================================================
# crossings.tcl : source check of every clock domain crossing
# =============================================================================

# Synchronizer first stages by cell name in the flattened netlist. Both
# synchronizer modules call their first flop meta_q, and every mnm_rst_sync
# instance name ends in rst_sync. The Gray pointers of mnm_async_fifo cross
# in its mnm_sync2 instances u_wr_ptr_sync and u_rd_ptr_sync.
set reset_stage_pattern *rst_sync.meta_q*
set level_stage_pattern *.meta_q*
set gray_stage_pattern  *_ptr_sync.meta_q*

# Block outputs that leave for another clock domain or for the SoC
set crossing_outputs {fe_enable core_clk_req acq_pwr_req snap_pwr_req acq_iso_en snap_iso_en pps irq}

proc clock_names {pin} {
  set names [lsort -unique [lmap clock [get_property $pin clocks] {get_name $clock}]]
  if {[llength $names] == 0} {
    return unclocked
  }
  return [join $names ,]
}

proc cell_pin {cell lib_pin} {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin lib_pin_name] eq $lib_pin} {
      return $pin
    }
  }
  error "crossings: [get_full_name $cell] has no pin $lib_pin"
}

proc cell_names {cells} {
  set names [lmap cell [lrange $cells 0 3] {
    format "%s (%s)" [get_full_name $cell] [get_property $cell ref_name]
  }]
  if {[llength $cells] > 4} {
    lappend names "[expr {[llength $cells] - 4}] more"
  }
  return [join $names ", "]
}

# Flop clock pins and block inputs in the fanin of a pin or port, and the
# cells between them and the pin other than buffers and inverters. The fanin
# follows the arcs that are timed, so the case analysis of the test inputs
# holds. A pin driven by a constant is its own startpoint and is dropped.
proc trace_sources {sink sink_cell} {
  set starts {}
  set start_cells {}
  foreach start [get_fanin -to $sink -flat -startpoints_only] {
    if {[get_property $start is_port]} {
      if {[get_property $start direction] eq "input"} {
        lappend starts $start
      }
    } elseif {[get_property $start is_register_clock]} {
      lappend starts $start
      lappend start_cells [get_full_name [get_cells -of_objects $start]]
    }
  }

  set logic {}
  foreach cell [get_fanin -to $sink -flat -only_cells] {
    set name [get_full_name $cell]
    if {[get_property $cell is_hierarchical] || $name eq $sink_cell || $name in $start_cells} {
      continue
    }
    if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} {
      lappend logic $cell
    }
  }
  return [list $starts $logic]
}

# Verdict on one source: exactly one flop, or a block input, with nothing
# but buffers and inverters in between. A flop must be clocked, and a
# synchronizer input must come from another clock.
proc source_verdict {sink sink_cell capture} {
  lassign [trace_sources $sink $sink_cell] starts logic
  if {[llength $logic] != 0} {
    return [list FAIL "through logic [cell_names $logic]"]
  }
  if {[llength $starts] != 1} {
    return [list FAIL "[llength $starts] sources"]
  }

  set start [lindex $starts 0]
  set name [get_full_name $start]
  if {[get_property $start is_port]} {
    if {$capture eq "-"} {
      return [list FAIL "driven by input $name"]
    }
    return [list PASS "block input $name"]
  }

  set cell [get_cells -of_objects $start]
  set launch [clock_names $start]
  set source "[get_full_name $cell] ($launch)"
  if {[cell_kind [get_property $cell ref_name]] ne "flops"} {
    return [list FAIL "driven by [get_property $cell ref_name] $source"]
  }
  if {$launch eq "unclocked"} {
    return [list FAIL "unclocked flop $source"]
  }
  if {$launch eq $capture} {
    return [list FAIL "flop of the capturing clock $source"]
  }
  return [list PASS "flop $source"]
}

# A reset synchronizer has its data input tied high and releases on its own
# clock. Its reset input asserts asynchronously and may combine resets, so
# the reset sources are listed only.
proc reset_stage_verdict {cell} {
  set data [cell_pin $cell D]
  set drivers [get_pins -quiet -of_objects [get_nets -quiet -of_objects $data] \
    -filter "direction == output"]
  set tie ""
  if {[llength $drivers] == 1} {
    set tie [get_property [get_cells -of_objects $drivers] ref_name]
  }
  set reset [cell_pin $cell RESET_B]
  set sources [lmap start [get_fanin -to $reset -flat -startpoints_only] {
    if {[get_property $start is_port]} {
      get_full_name $start
    } else {
      get_full_name [get_cells -of_objects $start]
    }
  }]
  set note "reset from [join [lsort $sources] {, }]"
  if {![string match *tiehi* $tie]} {
    return [list FAIL "data input not tied high, $note"]
  }
  return [list PASS "data tied high, $note"]
}

proc crossing_row {handle verdict kind clock endpoint note} {
  puts $handle [format "%-4s  %-7s  %-10s  %-56s  %s" $verdict $kind $clock $endpoint $note]
}

# Every crossing with its verdict goes to the report, which ends in the
# failure count. A pattern that matches nothing fails.
proc check_crossings {file_name} {
  global reset_stage_pattern level_stage_pattern gray_stage_pattern crossing_outputs
  set handle [open $file_name w]
  puts $handle "clock domain crossings: verdict, kind, capturing clock, endpoint, source"
  set checked 0
  set failures 0

  set reset_cells [get_cells -quiet -hierarchical $reset_stage_pattern]
  set gray_names [lmap cell [get_cells -quiet -hierarchical $gray_stage_pattern] {get_full_name $cell}]
  set level_cells {}
  foreach cell [get_cells -quiet -hierarchical $level_stage_pattern] {
    if {![string match $reset_stage_pattern [get_full_name $cell]]} {
      lappend level_cells $cell
    }
  }
  foreach {pattern count} [list $reset_stage_pattern [llength $reset_cells] \
      $level_stage_pattern [llength $level_cells] $gray_stage_pattern [llength $gray_names]] {
    if {$count == 0} {
      crossing_row $handle FAIL pattern - $pattern "matches no flop"
      incr failures
    }
  }

  foreach cell $level_cells {
    set name [get_full_name $cell]
    set kind [expr {$name in $gray_names ? "gray" : "level"}]
    set capture [clock_names [cell_pin $cell CLK]]
    set data [cell_pin $cell D]
    lassign [source_verdict $data $name $capture] verdict note
    if {$capture eq "unclocked"} {
      lassign {FAIL "unclocked synchronizer"} verdict note
    }
    crossing_row $handle $verdict $kind $capture [get_full_name $data] $note
    incr checked
    incr failures [expr {$verdict ne "PASS"}]
  }

  foreach cell $reset_cells {
    set capture [clock_names [cell_pin $cell CLK]]
    lassign [reset_stage_verdict $cell] verdict note
    if {$capture eq "unclocked"} {
      lassign {FAIL "unclocked synchronizer"} verdict note
    }
    crossing_row $handle $verdict reset $capture [get_full_name $cell] $note
    incr checked
    incr failures [expr {$verdict ne "PASS"}]
  }

  foreach name $crossing_outputs {
    set port [get_ports -quiet $name]
    if {[llength $port] == 0} {
      crossing_row $handle FAIL output - $name "no such output"
      incr failures
      continue
    }
    lassign [source_verdict $port "" -] verdict note
    crossing_row $handle $verdict output - $name $note
    incr checked
    incr failures [expr {$verdict ne "PASS"}]
  }

  puts $handle ""
  puts $handle "checked $checked"
  puts $handle "crossing_failures $failures"
  close $handle
  return $failures
}
