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
