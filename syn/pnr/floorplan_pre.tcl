# ============================================================================
# floorplan_pre.tcl : floorplan timing setup
# ============================================================================

# The reset nets are still unbuffered here, so the floorplan repair leaves
# recovery and removal alone. Every later step runs in its own OpenROAD
# process with the checks on, as is the timer's default. The flow sources
# this file inside a procedure, so the timer's variable is named globally.
set ::sta_recovery_removal_checks_enabled 0
