# Synthesis leaves every macro input on one unbuffered net that fans out to all the tiles,
# and buffers other wide nets as long chains, so the synthesis buffers are replaced by the
# flow's gain-based buffering before the netlist is timed. The paths that end at flops are
# reported apart from those that end at macros.
remove_buffers
repair_design -pre_placement

# Asynchronous set and reset pins are left out until the reset tree is built at placement.
set flop_pins {}
set macro_pins {}
foreach pin [all_registers -data_pins -edge_triggered] {
  if {[string match */RESETN [get_full_name $pin]] || [string match */SETN [get_full_name $pin]]} {
    continue
  } elseif {[string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend macro_pins $pin
  } else {
    lappend flop_pins $pin
  }
}

set report [open $::env(REPORTS_DIR)/1_synth_endpoints.rpt w]
foreach {name pins} [list flops $flop_pins macros $macro_pins] {
  if {[llength $pins] == 0} {
    puts $report "worst slack $name none"
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -sort_by_slack -to $pins] 0]
  puts $report "worst slack $name [format %.1f [get_property $path slack]]"
}
close $report

report_checks -path_delay max -to $flop_pins -fields {fanout} \
  > $::env(REPORTS_DIR)/1_synth_flop_path.rpt

# Ten worst endpoints of each group, by start and end point
foreach {name pins} [list flops $flop_pins macros $macro_pins] {
  set file $::env(REPORTS_DIR)/1_synth_worst_$name.rpt
  if {[llength $pins] == 0} {
    set report [open $file w]
    puts $report "no $name"
    close $report
  } else {
    report_checks -path_delay max -to $pins -group_path_count 10 -endpoint_path_count 1 \
      -sort_by_slack -format summary > $file
  }
}
