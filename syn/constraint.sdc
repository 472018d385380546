# =============================================================================
# constraint.sdc : clocks and port delays of mnm_top
# =============================================================================

current_design mnm_top

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period 12.219
set fe_period   61.095
set aon_period  30517.578

create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name fe_clk   -period $fe_period   [get_ports fe_clk]
create_clock -name aon_clk  -period $aon_period  [get_ports aon_clk]

# The domains meet only through synchronizers and the Gray-coded sample FIFO
set_clock_groups -asynchronous -group core_clk -group fe_clk -group aon_clk

# -----------------------------------------------------------------------------
# Port delays, as fractions of the port's clock period
# -----------------------------------------------------------------------------
set max_fraction 0.30
set min_fraction 0.05

proc constrain_ports {clock period inputs outputs} {
  global max_fraction min_fraction
  if {[llength $inputs] != 0} {
    set_input_delay -clock $clock -max [expr {$period * $max_fraction}] $inputs
    set_input_delay -clock $clock -min [expr {$period * $min_fraction}] $inputs
  }
  if {[llength $outputs] != 0} {
    set_output_delay -clock $clock -max [expr {$period * $max_fraction}] $outputs
    set_output_delay -clock $clock -min [expr {-$period * $min_fraction}] $outputs
  }
}

set fe_inputs [get_ports {fe_i_sign fe_i_mag fe_q_sign fe_q_mag fe_valid}]
set aon_inputs [get_ports {aon_wake_req}]
set core_inputs [get_ports {psel penable pwrite paddr* pwdata* awready wready bid* bresp* bvalid}]
set async_inputs [get_ports {core_rst_n fe_rst_n aon_rst_n timemark acq_pwr_ack snap_pwr_ack core_clk_ack
                             scan_en cg_test_en}]

constrain_ports fe_clk $fe_period $fe_inputs {}
constrain_ports aon_clk $aon_period $aon_inputs {}
constrain_ports core_clk $core_period $core_inputs [all_outputs]
constrain_ports core_clk $core_period $async_inputs {}

# Resets assert asynchronously and leave through reset synchronizers, the
# timemark and the power acknowledges are synchronized, and the test inputs
# are static in functional mode
set_false_path -from $async_inputs
