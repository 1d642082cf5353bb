# =============================================================================
# hold_repair.tcl : timing repair with a larger buffer allowance
# =============================================================================

# The flow's repair stops at 20 % of the instances in new buffers. A small
# block with wide SoC-side inputs needs more than that for hold, so the
# repair steps of the clock tree and global route get MLB_MAX_BUFFER_PERCENT.
rename repair_timing_helper repair_timing_default

proc repair_timing_helper { args } {
  repair_timing_default {*}$args -max_buffer_percent $::env(MLB_MAX_BUFFER_PERCENT)
}
