# Timing repair with the unit's own buffer allowance (RFT_HOLD_BUFFER_PERCENT)
rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper { args } {
  orfs_repair_timing_helper -max_buffer_percent $::env(RFT_HOLD_BUFFER_PERCENT) {*}$args
}
