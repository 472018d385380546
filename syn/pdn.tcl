# =============================================================================
# pdn.tcl : platform power grid plus the SRAM macro grid
# =============================================================================

source $::env(PLATFORM_DIR)/pdn.tcl

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
# The array supply is tied to the core supply
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# The macro pins sit on Metal4, so Metal5 stripes join them to the top grid
define_pdn_grid -name {sram_grid} -voltage_domains {CORE} -macro -cells {RM_IHPSG13_.*} \
  -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.0} -pitch {20.0} -offset {5.0}
add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
