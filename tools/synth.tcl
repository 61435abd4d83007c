# Synthesis of the switch with the worst slack of each top-level unit
#
# gatesyn tools/synth.tcl -top T -list FILE_LIST -sdc SDC -out DIR -threads N
#   -lib LIB... [-define NAME=VALUE...] [-unit INSTANCE...]

set options {top {} list {} sdc {} out {} threads 1}
set libs {}
set defines {}
set units {}
for {set index 0} {$index < [llength $argv]} {incr index 2} {
  set option [string range [lindex $argv $index] 1 end]
  set value [lindex $argv [expr {$index + 1}]]
  switch -- $option {
    lib {lappend libs $value}
    define {lappend defines $value}
    unit {lappend units $value}
    default {
      if {![dict exists $options $option]} {
        puts stderr "synth.tcl: unknown option -$option"
        exit 2
      }
      dict set options $option $value
    }
  }
}
dict for {option value} $options {
  if {$value eq ""} {
    puts stderr "synth.tcl: -$option missing"
    exit 2
  }
}
set out_dir [dict get $options out]
set top [dict get $options top]

# File lists hold sources, +define+NAME=VALUE, -f LIST and // comments
proc read_file_list {path sources_var defines_var} {
  upvar $sources_var sources
  upvar $defines_var defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] sources defines
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      puts stderr "synth.tcl: $path: option $word not understood"
      exit 2
    } else {
      lappend sources $word
    }
  }
}

set sources {}
read_file_list [dict get $options list] sources defines

# Synthesis, as the command-line target runs it
set_thread_count [dict get $options threads]
foreach lib $libs {
  read_liberty $lib
}
set define_words {}
foreach define $defines {
  lappend define_words -define $define
}
read_rtl -top $top {*}$define_words $sources
set_design_rules -same_polarity
read_sdc [dict get $options sdc]
synthesize
report_results
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.txt

# Worst slack by unit
#
# Every timed end (a flop's data pin or a macro's input pin) is charged to
# the instance of the top whose name its own begins with. The slack of a pin
# comes from the tool's timing of the netlist as written, before the buffering
# and sizing that layout adds, so it is far below the whole-design estimate of
# the run's note. The same timing's worst over the whole design is given first
# to compare with. Asynchronous clear and set pins are left out, as the reset
# tree is built in layout.
set ends [all_registers -data_pins]
foreach cell [get_cells -filter "is_macro==true" *] {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin direction] eq "input" && ![get_property $pin is_register_clock]} {
      lappend ends $pin
    }
  }
}
foreach pin $ends {
  set name [get_full_name $pin]
  if {[regexp {/(RESETN|SETN)$} $name]} {
    continue
  }
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set unit [lindex [split $name .] 0]
  if {![info exists worst($unit)] || $slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_end($unit) $name
  }
}

set missing 0
set report [open $out_dir/units.txt w]
puts $report [format "%-16s %10.1f  (netlist timing of the whole design)" $top [worst_slack]]
puts $report [format "%-16s %10s  %s" unit "slack (ps)" "worst end"]
foreach unit $units {
  if {[info exists worst($unit)]} {
    puts $report [format "%-16s %10.1f  %s" $unit $worst($unit) $worst_end($unit)]
  } else {
    puts $report [format "%-16s %10s  no timed end" $unit none]
    incr missing
  }
}
close $report
if {$missing > 0} {
  puts stderr "synth.tcl: $missing units without a timed end"
  exit 1
}
