# ASAP7 library times are in picoseconds
set clock_period 2083
set input_max 600
set input_min 50
set output_max 600
# outputs hold for 50 ps after the edge, as the inputs assume of their driver
set output_min -50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# hold is checked at one edge, where jitter cancels and the skew is
# propagated after the clock tree, so it keeps 10 ps; 50 ps there took
# over 45,000 hold buffers and a fifth of the cell area at 2,048 bins
set_clock_uncertainty -hold 10 [get_clocks clk]

# every port is synchronous to the sample clock; the reset is left untimed
# until the clock tree, because it is not buffered before placement
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
