# Timing repair with the unit's own buffer allowance (RFT_HOLD_BUFFER_PERCENT)
rename repair_timing_helper orfs_repair_timing_helper

# The platform marks every xp67 cell dont_use, the library's hold buffers among them, so hold
# repair would build its delay from BUFx2 at about 15 ps a stage in the BC corner. A unit that
# names its hold cells in RFT_HOLD_CELLS gets them back for the repair only, and the platform's
# list holds again for every later step.
proc repair_timing_helper { args } {
  set hold_cells {}
  if {[env_var_exists_and_non_empty RFT_HOLD_CELLS]} {
    foreach name $::env(RFT_HOLD_CELLS) {
      lappend hold_cells {*}[get_lib_cells */$name]
    }
    unset_dont_use $hold_cells
  }

  orfs_repair_timing_helper -max_buffer_percent $::env(RFT_HOLD_BUFFER_PERCENT) {*}$args

  if {[llength $hold_cells] > 0} {
    set_dont_use $hold_cells
  }
}
