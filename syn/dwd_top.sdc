# Dwight-DAS timing constraints (ASAP7 libraries count in ps)

set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
# Logic outside the block may use up to 30% of the cycle and always takes at
# least 5%, so every port is checked for setup and hold with room for both.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay [expr {0.05 * $clock_period}]
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $port_max_delay $data_inputs
set_input_delay -clock clk -min $port_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $port_min_delay [all_outputs]
