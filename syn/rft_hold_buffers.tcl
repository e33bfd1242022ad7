# Timing repair with the unit's own buffer allowance (RFT_HOLD_BUFFER_PERCENT)
rename repair_timing_helper orfs_repair_timing_helper

# Register branches
# Hold repair delays a driver only for loads whose setup slack can take the delay. Where an input
# feeds a flop or a macro pin directly and also logic on a long path, the delay fell on both and
# was taken back, so those register loads kept their whole hold violation (rft_arb's frame end
# flops at -381 ps). A unit with RFT_REGISTER_BRANCHES gets one buffer in front of the
# hold-failing flop and macro pins of every net that has other loads as well, so the repair can
# delay that branch alone. This runs once, before the first repair.
proc rft_register_branches {} {
  set block [ord::get_db_block]
  if {[llength [get_cells -quiet rft_register_branch*]] > 0} {
    return
  }
  set dbu [$block getDbUnitsPerMicron]
  set buffer [lindex $::env(MIN_BUF_CELL_AND_PORTS) 0]

  # Hold-failing data pins of flops and macros, by net
  set branches [dict create]
  foreach inst [get_cells *] {
    if {![regexp {^(DFF|fakeregfile)} [get_property $inst ref_name]]} {
      continue
    }
    foreach pin [get_pins -of_objects $inst -filter "direction==input"] {
      if {[regexp {(CLK|clk)$} [get_name $pin]]} {
        continue
      }
      set slack [get_property $pin slack_min]
      if {$slack eq "" || $slack >= 0} {
        continue
      }
      set net [get_nets -quiet -of_objects $pin]
      if {$net ne ""} {
        dict lappend branches [get_full_name $net] $pin
      }
    }
  }

  # One buffer at the middle of each branch whose net has other loads
  set count 0
  dict for {name pins} $branches {
    set net [get_nets $name]
    set loads [llength [get_pins -quiet -of_objects $net -filter "direction==input"]]
    incr loads [llength [get_ports -quiet -of_objects $net -filter "direction==output"]]
    if {$loads <= [llength $pins]} {
      continue
    }
    set x 0.0
    set y 0.0
    foreach pin $pins {
      set box [[sta::sta_to_db_inst [get_cells -of_objects $pin]] getBBox]
      set x [expr {$x + ([$box xMin] + [$box xMax]) / 2.0}]
      set y [expr {$y + ([$box yMin] + [$box yMax]) / 2.0}]
    }
    set n [llength $pins]
    # Names are given because insert_buffer crashes while making its own
    insert_buffer -buffer_cell $buffer -net $net -load_pins $pins \
      -buffer_name rft_register_branch_$count -net_name rft_register_branch_net_$count \
      -location [list [expr {$x / $n / $dbu}] [expr {$y / $n / $dbu}]]
    incr count
  }
  puts "Register branches: $count of [dict size $branches] nets with hold-failing register pins"
}

# The platform marks every xp67 cell dont_use, the library's hold buffers among them, so hold
# repair would build its delay from BUFx2 at about 15 ps a stage in the BC corner. A unit that
# names its hold cells in RFT_HOLD_CELLS gets them back for the repair only, and the platform's
# list holds again for every later step.
proc repair_timing_helper { args } {
  if {[env_var_exists_and_non_empty RFT_REGISTER_BRANCHES]} {
    rft_register_branches
  }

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
