# Pre-placement timing of one unit at the slow corner after fanout repair. Reset is unbuffered
# before placement, so only data pins are timed.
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
read_verilog $build/$top.v
link_design $top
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
