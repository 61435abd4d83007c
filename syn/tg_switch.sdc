# Core clock and port budgets of tg_switch; times in ps, the unit of the ASAP7 libraries

set clock_period 3103
set input_delay_max 620
set input_delay_min 50
set output_delay_max 620
set output_delay_min 50

# Inside the switch every unit's rst_n comes straight from the reset
# synchronizer's first flop and only clears the unit's own second stage, so it
# gets a flop's budget rather than that of a data pin. With the data budget,
# hold repair for the removal check at the fast corner put so many buffers on
# the reset tree that recovery failed at the slow corner. At the top the input
# only clears the synchronizer's first flop.
set reset_delay_max 310
set reset_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

set reset_inputs [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
if { [llength $reset_inputs] > 0 } {
  set data_inputs [delete_from_list $data_inputs $reset_inputs]
  set_input_delay -clock clk -max $reset_delay_max $reset_inputs
  set_input_delay -clock clk -min $reset_delay_min $reset_inputs
}

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
