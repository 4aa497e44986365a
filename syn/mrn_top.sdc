# ==============================================================================
# mrn_top.sdc
# Clock and port timing of mrn_top at 80 MHz
# ==============================================================================

set clock_period  12.5
set input_max     2.5
set input_min     0.3
set output_max    2.5
set output_min    0.3

# clock
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# data ports, reset included because it is synchronous
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
