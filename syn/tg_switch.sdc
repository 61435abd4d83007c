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
# request, and from the receive MAC's output register (tg_rx_mac) through the
# bypass and the buffer manager's stream release, to the arbiter's grant
# register. The default budgets would give each unit most of the cycle, so
# the cycle is split between them instead. Each wire between two units gets
# unit_wire_max, an allowance for the top's repeated wires that no layout
# here measures. The registers that start these paths must reach their pin
# by register_out_max, so that the next unit's input at the default budget
# covers them and a wire. The buffer manager (tg_ibm) must have its request
# and release out by fast_req_out_max and release_out_max, and the arbiter
# (tg_arbiter) takes them that much later, plus a wire.
set unit_wire_max 300
set register_out_max [expr { $input_delay_max - $unit_wire_max }]
set fast_req_out_max 1100
set release_out_max 1350

foreach name {lookup_ibm_fwd decide_fwd rx_beat_valid rx_beat} {
  set ports [get_ports -quiet $name]
  if { [llength $ports] > 0 && [get_property [lindex $ports 0] direction] eq "output" } {
    set_output_delay -clock clk -max [expr { $clock_period - $register_out_max }] $ports
  }
}

foreach {name out_max} [list ibm_arb_fast_req $fast_req_out_max ibm_arb_release $release_out_max] {
  set ports [get_ports -quiet $name]
  if { [llength $ports] == 0 } {
    continue
  }
  if { [get_property [lindex $ports 0] direction] eq "output" } {
    set_output_delay -clock clk -max [expr { $clock_period - $out_max }] $ports
  } else {
    set_input_delay -clock clk -max [expr { $out_max + $unit_wire_max }] $ports
  }
}
