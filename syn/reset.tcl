# same budget as the data inputs in mth.sdc
set_input_delay -clock clk -max 600 [get_ports i_rst_n]
set_input_delay -clock clk -min 50 [get_ports i_rst_n]
