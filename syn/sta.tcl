# Pre-placement timing of one unit, or of rft_top with the unit netlists, at the slow corner after
# fanout repair. Reset is unbuffered before placement, so only data pins are timed.
set build $::env(RFT_SYNTH_DIR)
set top $::env(RFT_TOP)
set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [glob $platform/lef/fakeregfile_*.lef]] {
  read_lef $lef
}
foreach lib [concat [lsort [glob $::env(RFT_LIB_DIR)/*.lib]] $::env(RFT_MACRO_LIBS)] {
  read_liberty $lib
}
set whole_block [expr {$top in {rft_top rft_top_ratio}}]
if {$whole_block} {
  foreach netlist [lsort -unique [lmap pair $::env(RFT_INSTANCES) {lindex [split $pair =] 1}]] {
    read_verilog $build/$netlist.v
  }
}
read_verilog $build/$top.v
link_design $top
puts "cells [llength [get_cells *]]"

# Clock and port delays of the layout, so that a unit's synthesis is timed against the same
# budget as its layout. Reset is unbuffered before placement and is left out.
read_sdc $::env(RFT_SDC)
set_false_path -from [get_ports rst_n]

repair_design
report_checks -path_delay max -format full -digits 1
report_wns -digits 1
report_tns -digits 1

# Worst paths that cross the unit boundary, from an input port and to an output port
puts "boundary paths"
report_checks -path_delay max -from [all_inputs -no_clocks] -format full -digits 1
report_checks -path_delay max -to [all_outputs] -format full -digits 1

if {!$whole_block} {
  exit
}

# Worst path between two units. A cell belongs to the unit instance that its flattened name
# starts with (u_book/...), and the cells of rft_top itself count as one more unit. Ports belong
# to none, so their paths are the boundary paths above.
proc unit_of {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return rft_top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

set members [dict create]
foreach cell [get_cells *] {
  dict lappend members [unit_of [get_full_name $cell]] $cell
}

# One search per receiving unit, from the cells of every other unit
set worst_slack {}
foreach unit [lsort [dict keys $members]] {
  set others {}
  dict for {other cells} $members {
    if {$other ne $unit} {
      lappend others {*}$cells
    }
  }
  set ends [find_timing_paths -from $others -to [dict get $members $unit] -path_delay max \
    -group_path_count 1]
  if {[llength $ends] == 0} {
    continue
  }
  set end [lindex $ends 0]
  set slack [expr {[$end slack] * 1e12}]
  set start [unit_of [get_full_name [[[$end path] start_path] pin]]]
  puts [format "crossing into %s: worst from %s, slack %.1f" $unit $start $slack]
  if {$worst_slack eq {} || $slack < $worst_slack} {
    set worst_slack $slack
    set worst_unit $unit
    set worst_from $others
  }
}

puts "unit crossing path"
report_checks -path_delay max -from $worst_from -to [dict get $members $worst_unit] -format full \
  -digits 1
