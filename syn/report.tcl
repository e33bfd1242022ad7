# Timing, size and routing summary of one unit after a flow stage (RFT_STAGE place or finish)
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(RFT_STAGE)
set out $::env(RFT_REPORT_DIR)
set results $::env(RESULTS_DIR)

proc need_file {path} {
  if {![file exists $path]} {
    error "missing $path"
  }
  return $path
}

# Design and parasitics
if {$stage eq "place"} {
  need_file $results/3_6_place_repair_timing.odb
  load_design 3_6_place_repair_timing.odb 3_place.sdc
  estimate_parasitics -placement
} elseif {$stage eq "finish"} {
  need_file $results/6_final.odb
  load_design 6_final.odb 6_final.sdc
  read_spef [need_file $results/6_final.spef]
} else {
  error "unknown stage $stage"
}

set block [ord::get_db_block]
set summary [open $out/summary.txt w]

# Cell and macro counts
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![string match {TAPCELL*} [$master getName]] && ![$master isFiller]} {
    incr cells
  }
}
puts $summary "cells $cells"
puts $summary "macros $macros"

# Worst path per corner and check
proc path_depth {path_end} {
  set path [$path_end path]
  set start_inst [get_cells -quiet -of_objects [[$path start_path] pin]]
  set stages 0
  set logic 0
  foreach pin [$path pins] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    set inst [get_cells -quiet -of_objects $pin]
    if {$inst eq "" || $inst eq $start_inst} {
      continue
    }
    incr stages
    if {![regexp {^(BUF|INV|HB)} [get_property $inst ref_name]]} {
      incr logic
    }
  }
  return [list $stages $logic]
}

foreach {corner check} {WC max BC max WC min BC min} {
  set ends [find_timing_paths -corner $corner -path_delay $check -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    error "no constrained $check path at $corner"
  }
  set path_end [lindex $ends 0]
  set kind [expr {$check eq "max" ? "setup" : "hold"}]
  lassign [path_depth $path_end] stages logic
  puts $summary "${kind}_${corner}_slack [sta::format_time [$path_end slack] 3]"
  puts $summary "${kind}_${corner}_start [get_full_name [[[$path_end path] start_path] pin]]"
  puts $summary "${kind}_${corner}_end [get_full_name [$path_end pin]]"
  puts $summary "${kind}_${corner}_stages $stages"
  puts $summary "${kind}_${corner}_logic $logic"
}
puts $summary "setup_failing_endpoints [sta::endpoint_violation_count max]"
puts $summary "hold_failing_endpoints [sta::endpoint_violation_count min]"

# Routing state
if {$stage eq "finish"} {
  set open_nets 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
      incr open_nets
    }
  }
  puts $summary "unrouted_nets $open_nets"
  set drc_report [need_file $::env(REPORTS_DIR)/5_route_drc.rpt]
  set drc [llength [regexp -all -inline {violation type} [read [open $drc_report]]]]
  puts $summary "route_drc $drc"
}
close $summary

# Worst paths in full
report_checks -corner WC -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
  -fields {fanout cap slew net} -digits 1 > $out/setup_paths.txt
report_checks -corner BC -path_delay min -group_path_count 3 -sort_by_slack -fields {fanout net} \
  -digits 1 > $out/hold_paths.txt
