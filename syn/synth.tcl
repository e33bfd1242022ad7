# Full-size synthesis of one unit on ASAP7, or of rft_top around the unit netlists
set build $::env(RFT_SYNTH_DIR)
set top $::env(RFT_TOP)
set libs [lsort [glob $::env(RFT_LIB_DIR)/*.lib]]
set lib_args [concat {*}[lmap lib $libs {list -liberty $lib}]]

# Register-file macros come in as black boxes from their liberty views
set macro_args {}
foreach macro_lib $::env(RFT_MACRO_LIBS) {
  yosys read_liberty -lib $macro_lib
  lappend macro_args --blackboxed-module [file rootname [file tail $macro_lib]]
}

# Units of the ratio build and the snapshot line's receiver are kept under names of their own.
# A unit takes the calendar configuration unless its CFG is set, so the ratio one is passed.
set module $top
set params {}
if {[string match *_ratio $top]} {
  set module [string range $top 0 end-6]
  lappend params -G CFG=rft_pkg::RFT_CFG_RATIO
}
if {$module eq "rft_rx_snap"} {
  set module rft_rx
  lappend params -G SNAPSHOT=1
}

if {$module eq "rft_top"} {
  yosys read_slang -D SYNTHESIS -f $::env(RFT_FILELIST) --top rft_top --best-effort-hierarchy \
    {*}$params {*}$macro_args

  # Each unit instance becomes a black box of the netlist that the unit's own run wrote, so its
  # ports are checked against that netlist. The units' elaborated modules are then unused.
  foreach pair $::env(RFT_INSTANCES) {
    lassign [split $pair =] instance netlist
    yosys chtype -set $netlist rft_top/$instance
  }
  foreach netlist [lsort -unique [lmap pair $::env(RFT_INSTANCES) {lindex [split $pair =] 1}]] {
    yosys read_verilog -lib $build/$netlist.v
  }
} else {
  yosys read_slang -D SYNTHESIS -f $::env(RFT_FILELIST) --top $module {*}$params {*}$macro_args
}
if {$module ne $top} {
  yosys rename $module $top
}

yosys hierarchy -check -top $top
yosys synth -top $top -flatten
yosys dfflibmap -liberty [lsearch -inline $libs *SEQ*] -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
yosys opt
yosys setundef -zero
# ABC stops with status B when the sequential library is in its list, so it gets the others
set comb_args [concat {*}[lmap lib [lsearch -all -inline -not $libs *SEQ*] {list -liberty $lib}]]
yosys abc -D 2560 {*}$comb_args -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys tee -o $build/$top.stat stat {*}$lib_args
yosys write_verilog -noattr $build/$top.v
