# Sign-off figures after the final extraction, one file a check

set signoff_dir $::env(REPORTS_DIR)

# Worst and violating endpoints at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set base $signoff_dir/6_signoff_${corner}_${delay}
    report_checks -path_delay $delay -corner $corner -format end \
      -group_path_count 1 > ${base}_worst.rpt
    report_checks -path_delay $delay -corner $corner -format end \
      -group_path_count 1000000 -slack_max 0 > ${base}_violators.rpt
    report_checks -path_delay $delay -corner $corner \
      -fields {capacitance slew fanout} -digits 1 > ${base}_path.rpt
  }
}

# Signal nets of two or more pins that carry no routed wire
set nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}

set report [open $signoff_dir/6_signoff_nets.rpt w]
puts $report "nets $nets unrouted [llength $unrouted]"
foreach name $unrouted {
  puts $report "unrouted $name"
}
close $report

# Segments of the paths that go on in another unit: the worst path of each
# at the slow corner, from or to the unit's ports (an empty list is any
# register), for the sums of the paths between units
set segments {
  rx_out {} {rx_beat_valid rx_beat}
  parser_key {rx_beat_valid rx_beat} {parser_key_valid parser_key_vid parser_key_da parser_key_sa}
  decide_req {parser_key_valid parser_key_vid parser_key_da parser_key_sa} {decide_da_req decide_sa_req}
  decide_result {copy_da_result copy_sa_result} {}
  decide_out {} {decide_fwd}
  copy_req {port_copy_da_req port_copy_sa_req} {}
  copy_result {} {copy_port_da_result copy_port_sa_result}
  ibm_fast_req {fwd} {ibm_arb_fast_req}
  ibm_fast_req_any {} {ibm_arb_fast_req}
  ibm_release {} {ibm_arb_release}
  ibm_bypass_release {rx_beat_valid rx_beat} {ibm_arb_release}
  arbiter_fast_req {ibm_arb_fast_req} {}
  arbiter_release {ibm_arb_release} {}
}
set shared_outputs {}
foreach {label from to} $segments {
  set args {}
  set present 1
  foreach {option names} [list -from $from -to $to] {
    if { [llength $names] == 0 } {
      continue
    }
    set ports [get_ports -quiet $names]
    set direction [expr { $option eq "-from" ? "input" : "output" }]
    if { [llength $ports] == 0 || [get_property [lindex $ports 0] direction] ne $direction } {
      set present 0
      break
    }
    lappend args $option $ports
    if { $option eq "-to" } {
      set shared_outputs [concat $shared_outputs $ports]
    }
  }
  if { !$present } {
    continue
  }
  report_checks -path_delay max -corner WC {*}$args -format end \
    -group_path_count 1 > $signoff_dir/6_signoff_segment_${label}.rpt
}

# Latest arrival at the other outputs, which the next unit takes at the
# default input budget
set outputs [all_outputs]
if { [llength $shared_outputs] > 0 } {
  set outputs [delete_from_list $outputs $shared_outputs]
}
if { [llength $outputs] > 0 } {
  report_checks -path_delay max -corner WC -to $outputs -format end \
    -group_path_count 1 > $signoff_dir/6_signoff_outputs.rpt
} else {
  set report [open $signoff_dir/6_signoff_outputs.rpt w]
  puts $report "every output ends a segment"
  close $report
}
