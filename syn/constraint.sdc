# =============================================================================
# constraint.sdc : clocks and port delays of the block or one unit
# =============================================================================

set core_period  12.219
set fe_period    61.095
set aon_period   30517.578
set max_fraction 0.30
set min_fraction 0.05

proc present {names} {
  set found {}
  foreach name $names {
    if {[llength [get_ports -quiet $name]] != 0} {
      lappend found $name
    }
  }
  return $found
}

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# The block has core_clk alone and derives the gated clocks through its clock
# gates. A unit sees one or more gated copies as ports instead, and each gets
# the core period and phase, so paths between them form one domain.
set core_clocks [present {core_clk acq_clk eng_clk eng0_clk eng1_clk loop_clk}]
set reference   [lindex $core_clocks 0]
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

# The domains meet only through synchronizers and the Gray-coded sample FIFO
if {[llength $groups] > 2} {
  set_clock_groups -asynchronous {*}$groups
}

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set clock_ports  [present {core_clk acq_clk eng_clk eng0_clk eng1_clk loop_clk fe_clk aon_clk}]
set fe_inputs    [present {fe_i_sign fe_i_mag fe_q_sign fe_q_mag fe_valid}]
set aon_inputs   [present {aon_wake_req}]
set async_inputs [present {timemark acq_pwr_ack snap_pwr_ack core_clk_ack scan_en cg_test_en}]
foreach port [get_ports -quiet *rst_n] {
  if {[get_property $port direction] eq "input"} {
    lappend async_inputs [get_name $port]
  }
}

set core_inputs {}
set other_inputs [concat $clock_ports $fe_inputs $aon_inputs $async_inputs]
foreach port [all_inputs] {
  set name [get_name $port]
  if {[lsearch -exact $other_inputs $name] < 0} {
    lappend core_inputs $name
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every port gets a maximum delay as a fraction of the period of its clock.
# The minimum delays are fractions of the core period on every clock,
# because a hold margin of 5 % of the always-on period (1.5 us) could never be
# met. Ports without a clock of their own are given the core clock.
proc constrain_inputs {clock period ports} {
  global max_fraction min_fraction core_period
  if {[llength $ports] != 0} {
    set_input_delay -clock $clock -max [expr {$period * $max_fraction}] [get_ports $ports]
    set_input_delay -clock $clock -min [expr {$core_period * $min_fraction}] [get_ports $ports]
  }
}

constrain_inputs fe_clk     $fe_period   $fe_inputs
constrain_inputs aon_clk    $aon_period  $aon_inputs
constrain_inputs $reference $core_period $core_inputs
constrain_inputs $reference $core_period $async_inputs

proc constrain_outputs {clock period ports} {
  global max_fraction min_fraction core_period
  if {[llength $ports] != 0} {
    set_output_delay -clock $clock -max [expr {$period * $max_fraction}] [get_ports $ports]
    set_output_delay -clock $clock -min [expr {-$core_period * $min_fraction}] [get_ports $ports]
  }
}

set aon_outputs {}
if {[llength [present aon_clk]] != 0} {
  set aon_outputs [present {core_clk_req}]
}
set core_outputs {}
foreach port [all_outputs] {
  set name [get_name $port]
  if {[lsearch -exact $aon_outputs $name] < 0} {
    lappend core_outputs $name
  }
}

constrain_outputs aon_clk    $aon_period  $aon_outputs
constrain_outputs $reference $core_period $core_outputs

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# Resets assert asynchronously and leave through reset synchronizers, the
# timemark and the power acknowledges pass through two-flop synchronizers,
# and the test inputs are static in functional mode
if {[llength $async_inputs] != 0} {
  set_false_path -from [get_ports $async_inputs]
}
