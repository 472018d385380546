# =============================================================================
# constraint.sdc : clocks and port delays of the block or one unit
# =============================================================================

set core_period  12.219
set fe_period    61.095
set aon_period   30517.578
set port_share   0.50
set port_latency 0.30
set port_min     0.10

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
#
# A port of a unit meets a flop of a neighbouring unit on the same clock
# tree, so port delays are taken from a virtual copy of each domain's clock
# that carries the tree's insertion delay, not from the ideal edge. The
# latency is that of the smaller units' trees at the fast corner.
set core_clocks [present {core_clk acq_clk eng_clk eng0_clk eng1_clk loop_clk}]
foreach name $core_clocks {
  create_clock -name $name -period $core_period [get_ports $name]
}
create_clock -name core_port -period $core_period
set groups [list -group [concat $core_clocks core_port]]

if {[llength [present fe_clk]] != 0} {
  create_clock -name fe_clk -period $fe_period [get_ports fe_clk]
  create_clock -name fe_port -period $fe_period
  lappend groups -group {fe_clk fe_port}
}
if {[llength [present aon_clk]] != 0} {
  create_clock -name aon_clk -period $aon_period [get_ports aon_clk]
  create_clock -name aon_port -period $aon_period
  lappend groups -group {aon_clk aon_port}
}
set_clock_latency $port_latency [get_clocks *_port]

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
set async_inputs [present {timemark acq_pwr_ack snap_pwr_ack core_clk_ack}]
set test_inputs  [present {scan_en cg_test_en}]

# Only the block's own reset pins are asynchronous. A unit's reset ports carry
# the outputs of the block's reset synchronizers and of the ACQ domain reset
# flop, so they are timed like any other input of their domain, and recovery
# and removal are checked at every flop behind them.
if {[current_design] eq "mnm_top"} {
  set async_inputs [concat $async_inputs [present {core_rst_n fe_rst_n aon_rst_n}]]
} else {
  set fe_inputs  [concat $fe_inputs [present fe_rst_n]]
  set aon_inputs [concat $aon_inputs [present aon_rst_n]]
}

set core_inputs {}
set other_inputs [concat $clock_ports $fe_inputs $aon_inputs $async_inputs $test_inputs]
foreach port [all_inputs] {
  set name [get_name $port]
  if {[lsearch -exact $other_inputs $name] < 0} {
    lappend core_inputs $name
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# A path between two units is split at the port. The driving unit must
# settle it within half the period after the virtual clock edge, and the
# receiving unit gets the other half, so the two layouts together fit one
# period. At the short end the port is taken to change no earlier than a
# clock-to-Q at the fast corner after that edge, which the driving unit must
# also meet. Ports without a clock of their own are given the core clock.
proc constrain_inputs {clock period ports} {
  global port_share port_min
  if {[llength $ports] != 0} {
    set_input_delay -clock $clock -max [expr {$period * $port_share}] [get_ports $ports]
    set_input_delay -clock $clock -min $port_min [get_ports $ports]
  }
}

constrain_inputs fe_port   $fe_period   $fe_inputs
constrain_inputs aon_port  $aon_period  $aon_inputs
constrain_inputs core_port $core_period $core_inputs
constrain_inputs core_port $core_period $async_inputs

proc constrain_outputs {clock period ports} {
  global port_share port_min
  if {[llength $ports] != 0} {
    set_output_delay -clock $clock -max [expr {$period * (1.0 - $port_share)}] [get_ports $ports]
    set_output_delay -clock $clock -min [expr {-$port_min}] [get_ports $ports]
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

constrain_outputs aon_port  $aon_period  $aon_outputs
constrain_outputs core_port $core_period $core_outputs

# The job queue answers the host's strobes, the sleep stop, the snapshot
# status and the reacquisition offer in the cycle in which they arrive, so
# these paths pass through mnm_acqctl from one unit into another and cross
# two boundaries in one period. Their ports split the period in thirds
# instead of halves: the driving unit, mnm_acqctl and the receiving unit
# have a third each.
set through_unit  mnm_acqctl
set through_ports {host_acq_capture host_acq_capture_abort host_acq_flush host_acq_push
                   post_acq_job pwr_acq_stop snap_acqctl_status acq_host_capture_refuse
                   acq_host_status acq_post_job_ready acqctl_snap_abort}
if {[current_design] eq $through_unit} {
  set far_share [expr {1.0 / 3.0}]
} else {
  set far_share [expr {2.0 / 3.0}]
}
set through [present $through_ports]
if {[llength $through] != 0} {
  set far_delay [expr {$core_period * $far_share}]
  set through_inputs  [get_ports -quiet $through -filter "direction == input"]
  set through_outputs [get_ports -quiet $through -filter "direction == output"]
  if {[llength $through_inputs] != 0} {
    set_input_delay -clock core_port -max $far_delay $through_inputs
  }
  if {[llength $through_outputs] != 0} {
    set_output_delay -clock core_port -max $far_delay $through_outputs
  }
}

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The block's resets assert asynchronously and leave through reset
# synchronizers, and the timemark and the power acknowledges pass through
# two-flop synchronizers
if {[llength $async_inputs] != 0} {
  set_false_path -from [get_ports $async_inputs]
}

# Functional mode
if {[llength $test_inputs] != 0} {
  set_case_analysis 0 [get_ports $test_inputs]
}
