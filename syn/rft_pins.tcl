# Clock pin placement before the pin placer runs
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_left [expr {double([$die xMin]) / $dbu}]
set die_width [expr {double([$die dx]) / $dbu}]

# Clock pin alone in the middle of the bottom edge
# With data pins one track away the router left M5 spacing violations at the clock pin, so the
# clock sits halfway between two M5 power stripes (5.4 um pitch from 2.3 um) and no other pin
# comes within 2 um of it on that edge.
set stripe_pitch 5.4
set stripe_start 2.3
set track_pitch 0.048
set track_offset 0.012
set stripe [expr {round(($die_left + $die_width / 2 - $stripe_start) / $stripe_pitch)}]
set target [expr {$stripe_start + $stripe * $stripe_pitch + $stripe_pitch / 2}]
set clock_x [expr {$track_offset + round(($target - $track_offset) / $track_pitch) * $track_pitch}]
place_pin -pin_name clk -layer M5 -location [list $clock_x 0] -pin_size {0.024 0.2} \
  -force_to_die_boundary

set keep_out 2
set excluded [format "bottom:%.3f-%.3f" [expr {$clock_x - $keep_out}] [expr {$clock_x + $keep_out}]]
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] -exclude $excluded]
