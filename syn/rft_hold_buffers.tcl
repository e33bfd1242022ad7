# Timing repair with the unit's own buffer allowance (RFT_HOLD_BUFFER_PERCENT)
rename repair_timing_helper orfs_repair_timing_helper

# Register branches
# Hold repair delays a driver only for loads whose setup slack can take the delay, and it adds one
# cell per driver and visit. Where an input feeds a flop or a macro pin directly and also logic on
# a long path, the delay fell on both and was taken back, so those register loads kept their whole
# hold violation (rft_arb's frame end flops at -381 ps), and the other inputs needed more visits
# than the repair makes. A unit with RFT_REGISTER_CHAIN (a buffer, a hold cell and the hold cell's
# delay in ps at WC and BC) gets, before its first repair, a branch of its own in front of the
# hold-failing flop and macro pins of each net: the buffer where the net has other loads, then as
# many hold cells as the worst hold slack of those pins asks for in either corner, as far as their
# setup slack allows. The repair then only finishes what is left.
proc rft_register_branches {} {
  if {[llength [get_cells -quiet rft_register_branch*]] > 0} {
    return
  }
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  lassign $::env(RFT_REGISTER_CHAIN) buffer chain_cell delay_wc delay_bc

  # Hold slack of every failing endpoint in each corner
  set slacks [dict create]
  set pin_objects [dict create]
  foreach corner {WC BC} {
    foreach path_end [find_timing_paths -corner $corner -path_delay min -slack_max 0 \
                        -group_path_count 100000 -endpoint_path_count 1] {
      set pin [$path_end pin]
      dict set slacks [get_full_name $pin] $corner [sta::format_time [$path_end slack] 3]
      dict set pin_objects [get_full_name $pin] $pin
    }
  }

  # Failing data pins of flops and macros, by net
  set branches [dict create]
  set net_objects [dict create]
  dict for {name pin} $pin_objects {
    if {![regexp {^(DFF|fakeregfile)} [get_property [get_cells -of_objects $pin] ref_name]]} {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne ""} {
      dict lappend branches [get_full_name $net] $pin
      dict set net_objects [get_full_name $net] $net
    }
  }

  set split 0
  set cells 0
  dict for {name pins} $branches {
    set net [dict get $net_objects $name]

    # Cells for the worst pin in either corner, within the setup slack less 100 ps
    set need 0
    set setup 1e9
    foreach pin $pins {
      set pin_name [get_full_name $pin]
      foreach {corner delay} [list WC $delay_wc BC $delay_bc] {
        if {[dict exists $slacks $pin_name $corner]} {
          set slack [dict get $slacks $pin_name $corner]
          set need [expr {max($need, int(ceil(-$slack / $delay)))}]
        }
      }
      set setup [expr {min($setup, [get_property $pin slack_max])}]
    }
    set room [expr {int(floor(($setup - 100.0) / ($delay_wc * 1.3)))}]
    set count [expr {max(0, min($need, $room))}]

    set loads [llength [get_pins -quiet -of_objects $net -filter "direction==input"]]
    incr loads [llength [get_ports -quiet -of_objects $net -filter "direction==output"]]
    set shared [expr {$loads > [llength $pins]}]
    if {!$shared && $count == 0} {
      continue
    }

    # Cells go to the middle of the pins and are legalized with the repair's own
    set x 0.0
    set y 0.0
    foreach pin $pins {
      set box [[sta::sta_to_db_inst [get_cells -of_objects $pin]] getBBox]
      set x [expr {$x + ([$box xMin] + [$box xMax]) / 2.0}]
      set y [expr {$y + ([$box yMin] + [$box yMax]) / 2.0}]
    }
    set n [llength $pins]
    set location [list [expr {$x / $n / $dbu}] [expr {$y / $n / $dbu}]]

    set chain {}
    if {$shared} {
      lappend chain $buffer
      incr split
    }
    for {set i 0} {$i < $count} {incr i} {
      lappend chain $chain_cell
    }

    # Names are given because insert_buffer crashes while making its own
    set driver_net $net
    foreach cell $chain {
      insert_buffer -buffer_cell $cell -net $driver_net -load_pins $pins \
        -buffer_name rft_register_branch_$cells -net_name rft_register_branch_net_$cells \
        -location $location
      set driver_net [get_nets -of_objects [lindex $pins 0]]
      incr cells
    }
  }
  puts "Register branches: $cells cells on [dict size $branches] nets, $split of them split"
}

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

  if {[env_var_exists_and_non_empty RFT_REGISTER_CHAIN]} {
    rft_register_branches
  }

  orfs_repair_timing_helper -max_buffer_percent $::env(RFT_HOLD_BUFFER_PERCENT) {*}$args

  if {[llength $hold_cells] > 0} {
    set_dont_use $hold_cells
  }
}
