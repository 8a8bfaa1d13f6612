# Adagrad engine top, layout constraints

# Times are in picoseconds, the unit of the ASAP7 cell libraries
set clock_period 2083

# Port budgets of a neighbour that registers its outputs and inputs
set input_delay_max [expr {round(0.2 * $clock_period)}]
set input_delay_min 30
set output_delay_max [expr {round(0.2 * $clock_period)}]
set output_delay_min -20

# Create the clock
create_clock -name clk -period $clock_period [get_ports clk_i]

# Time the ports against a virtual clock of the same period, which stays
# ideal, so that an input's hold check carries the whole early clock tree
# delay and the layout pads it with hold buffers
create_clock -name clk_io -period $clock_period

# Delay every input but the clock, the reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_io $data_inputs
set_input_delay -min $input_delay_min -clock clk_io $data_inputs

# Delay every output
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]
