# Timing constraints of one rft unit in the layout flow
set period 2560
create_clock -name clk -period $period [get_ports clk]

# Unit ports
# Another unit's register sits on each side of a port, so a quarter of the period is left for
# that unit's logic and wire. The minimum delays give no credit for its clock-to-output time.
set port_max [expr {$period / 4}]
set port_min 0
set_input_delay -clock clk -max $port_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $port_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $port_max [all_outputs]
set_output_delay -clock clk -min $port_min [all_outputs]
