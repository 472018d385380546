# =============================================================================
# floorplan_timing.tcl : floorplan repair on data pins only
# =============================================================================

# The reset synchronizer outputs reach thousands of flops through one
# unbuffered net until placement, so their recovery slack is meaningless here
set ::sta_recovery_removal_checks_enabled 0
