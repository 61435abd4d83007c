# Core clock and port budgets of tg_switch; times in ps, the unit of the ASAP7 libraries

set clock_period 3103
set input_delay_max 620
set input_delay_min 50
set output_delay_max 620
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
