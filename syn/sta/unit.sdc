# =============================================================================
# unit.sdc : clocks and port delays of one unit
# =============================================================================

set core_period 12.219
set fe_period   61.095
set aon_period  30517.578
set max_fraction 0.30

proc present {names} {
  set found {}
  foreach name $names {
    set port [get_ports -quiet $name]
    if {[llength $port] != 0} {
      lappend found $name
    }
  }
  return $found
}

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# A unit sees the core clock either directly or as one of the gated copies
# that the top derives from it. Every copy gets the core period and phase, so
# paths between them are timed as one synchronous domain.
set core_clocks [present {core_clk acq_clk eng_clk eng0_clk eng1_clk loop_clk}]
set reference [lindex $core_clocks 0]
foreach name $core_clocks {
  create_clock -name $name -period $core_period [get_ports $name]
}
set groups [list -group $core_clocks]

if {[llength [present fe_clk]] != 0} {
  create_clock -name fe_clk -period $fe_period [get_ports fe_clk]
  lappend groups -group fe_clk
}
if {[llength [present aon_clk]] != 0} {
  create_clock -name aon_clk -period $aon_period [get_ports aon_clk]
  lappend groups -group aon_clk
}
if {[llength $groups] > 2} {
  set_clock_groups -asynchronous {*}$groups
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set clock_ports [present {core_clk acq_clk eng_clk eng0_clk eng1_clk loop_clk fe_clk aon_clk}]
set fe_inputs   [present {fe_i_sign fe_i_mag fe_q_sign fe_q_mag fe_valid}]
set aon_inputs  [present {aon_wake_req}]
set async_inputs [present {timemark acq_pwr_ack snap_pwr_ack core_clk_ack scan_en cg_test_en}]
foreach port [get_ports -quiet *rst_n] {
  if {[get_property $port direction] eq "input"} {
    lappend async_inputs [get_name $port]
  }
}

set core_inputs {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {[lsearch -exact [concat $clock_ports $fe_inputs $aon_inputs $async_inputs] $name] < 0} {
    lappend core_inputs $name
  }
}

if {[llength $fe_inputs] != 0} {
  set_input_delay -clock fe_clk [expr {$fe_period * $max_fraction}] [get_ports $fe_inputs]
}
if {[llength $aon_inputs] != 0} {
  set_input_delay -clock aon_clk [expr {$aon_period * $max_fraction}] [get_ports $aon_inputs]
}
if {[llength $core_inputs] != 0} {
  set_input_delay -clock $reference [expr {$core_period * $max_fraction}] [get_ports $core_inputs]
}
set_output_delay -clock $reference [expr {$core_period * $max_fraction}] [all_outputs]

# Resets leave through reset synchronizers and stay unbuffered until placement,
# the acknowledges and the timemark are synchronized, and the test inputs are
# static in functional mode
if {[llength $async_inputs] != 0} {
  set_false_path -from [get_ports $async_inputs]
}
