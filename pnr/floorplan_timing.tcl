# =============================================================================
# floorplan_timing.tcl : time data pins only before placement
# =============================================================================

# The reset tree is not buffered until placement, so its recovery and removal
# checks are left out of the floorplan repair, which would otherwise spend
# itself on the unbuffered reset net.
set ::sta_recovery_removal_checks_enabled 0
