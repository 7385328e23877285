# clock and port budgets of sqs_eru.sdc for a unit or shared piece on its own
set clock_period 1875
set input_delay_max 450
set input_delay_min 30
set output_delay_max 450
set output_delay_min 30

create_clock -name i_clk -period $clock_period [get_ports i_clk]
create_clock -name io_clk -period $clock_period

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -clock io_clk -max $input_delay_max $data_inputs
set_input_delay -clock io_clk -min $input_delay_min $data_inputs
set_output_delay -clock io_clk -max $output_delay_max [all_outputs]
set_output_delay -clock io_clk -min $output_delay_min [all_outputs]

# The FLR request of sqs_rst comes from the clock domain of the PCIe core and
# enters only through the synchronizer wrapper, so no path from it is timed.
set flr_request [get_ports -quiet i_flr_req]
if {[llength $flr_request] > 0} {
  set_false_path -from $flr_request
}
