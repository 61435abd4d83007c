# Core clock and port budgets of tg_switch and of each unit laid out alone;
# times in ps, the unit of the ASAP7 libraries

set clock_period 3103
set input_delay_max 620
set input_delay_min 50
set output_delay_max 620
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# A unit's rst_n clears only its own reset stage, one register, so it takes
# the budget of a data pin
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Paths between units
#
# A port named below exists only in the units that the comments name, so at
# the top of the switch none of this applies. The fast path runs through
# logic in three units within one cycle: from the decision register
# (tg_fwd_decide, and tg_lookup around it) through the buffer manager's fast
# request, and from the receive MAC's output queue (tg_rx_mac) through the
# bypass and the buffer manager's stream release, to the arbiter's grant
# register. The default budgets would give each unit most of the cycle, so
# the cycle is split between them instead. Each wire between two units gets
# unit_wire_max, an allowance for the top's repeated wires that no layout
# here measures. The decision register must reach its pin by
# register_out_max, so that the buffer manager's input at the default budget
# covers it and a wire. The receive beat leaves the output queue through its
# read select, so it gets until rx_out_max, and the buffer manager and the
# lookup take it a wire later. The buffer manager (tg_ibm) must have its
# request and release out by fast_req_out_max and release_out_max, and the
# arbiter (tg_arbiter) takes them a wire later.
set unit_wire_max 300
set register_out_max [expr { $input_delay_max - $unit_wire_max }]
set rx_out_max 520
set fast_req_out_max 1100
set release_out_max 1450

proc shared_port_budget { name out_max } {
  set ports [get_ports -quiet $name]
  if { [llength $ports] == 0 } {
    return
  }
  if { [get_property [lindex $ports 0] direction] eq "output" } {
    set_output_delay -clock clk -max [expr { $::clock_period - $out_max }] $ports
  } else {
    set_input_delay -clock clk -max [expr { $out_max + $::unit_wire_max }] $ports
  }
}

shared_port_budget lookup_ibm_fwd $register_out_max
shared_port_budget decide_fwd $register_out_max
shared_port_budget rx_beat_valid $rx_out_max
shared_port_budget rx_beat $rx_out_max
shared_port_budget ibm_arb_fast_req $fast_req_out_max
shared_port_budget ibm_arb_release $release_out_max
