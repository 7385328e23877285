# times in ps, the unit of the ASAP7 libraries
set clock_period 1875
set input_delay_max 450
set input_delay_min 30
set output_delay_max 450
set output_delay_min 30

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# The neighbors' registers sit on the same clock tree as the block's, so the
# ports are timed against a virtual copy of i_clk that layout must give the
# insertion delay of the tree.
create_clock -name io_clk -period $clock_period

# port budgets of the neighbors
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -clock io_clk -max $input_delay_max $data_inputs
set_input_delay -clock io_clk -min $input_delay_min $data_inputs
set_output_delay -clock io_clk -max $output_delay_max [all_outputs]
set_output_delay -clock io_clk -min $output_delay_min [all_outputs]

# The VF FLR requests come from the clock domain of the PCIe core and reach
# only the first stage of the two-stage synchronizer in the function unit, so
# no path from them is timed. The acknowledges leave from registers and keep
# their output delays.
set_false_path -from [get_ports i_vf_flr_req*]
