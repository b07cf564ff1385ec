# =============================================================================
# floorplan_restore.tcl : time reset pins again after the floorplan
# =============================================================================

# The floorplan constraints are written after this hook, and they carry the
# setting on to every later step, so the checks must be back on here.
set ::sta_recovery_removal_checks_enabled 1
