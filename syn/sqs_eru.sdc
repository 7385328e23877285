# times in ps, the unit of the ASAP7 libraries
set clock_period 1875
set input_delay_max 450
set input_delay_min 30
set output_delay_max 450
set output_delay_min 30

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# port budgets for neighbors that launch and capture on i_clk
set clock_port [get_ports i_clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -clock i_clk -max $input_delay_max $data_inputs
set_input_delay -clock i_clk -min $input_delay_min $data_inputs
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]

# The FLR request comes from the PCIe core's own clock domain and is taken
# only through the synchronizer wrapper, so no path from it is timed.
set flr_port [get_ports -quiet i_flr_req]
if {[llength $flr_port] > 0} {
  set_false_path -from $flr_port
}
