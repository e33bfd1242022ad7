# Timing constraints of one rft unit in the layout flow
set period 2560
create_clock -name clk -period $period [get_ports clk]

# Budget of a path between two units
# The driving unit's logic after its flop and the receiving unit's logic before its flop share
# one period, less a reserve for the route between the units (128 ps) and the skew between
# their clock trees (128 ps). Each side gets half of the rest, so a port's external delay is
# the other side's half plus the reserve.
set route_reserve 128
set skew_reserve 128
set unit_budget [expr {($period - $route_reserve - $skew_reserve) / 2}]
set port_max [expr {$period - $unit_budget}]

# Hold across the boundary
# The receiving clock may be up to the skew reserve later than the driving one, so each side
# keeps half of the skew reserve as minimum delay between its flop and the port.
set port_min [expr {-$skew_reserve / 2}]

set_input_delay -clock clk -max $port_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $port_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $port_max [all_outputs]
set_output_delay -clock clk -min $port_min [all_outputs]
