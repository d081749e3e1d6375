# one unit of pfd_top at 3.0 ns; ASAP7 times are in picoseconds
set clock_period 3000
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# every port but the clock, the synchronized reset included, since a unit's rst_n comes from the
# synchronizer flop in pfd_top
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_delay_max $unit_inputs
set_input_delay -clock clk -min $input_delay_min $unit_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
