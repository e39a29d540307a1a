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

# The reports below are written even if one of them fails, with the error in place of the
# paths, so that a slip in them does not throw away the synthesis before it.
proc write_failure {file message} {
  set report [open $file a]
  puts $report "report failed: $message"
  close $report
}

# Ten worst endpoints of each group, by start and end point
foreach {name pins} [list flops $flop_pins macros $macro_pins] {
  set file $::env(REPORTS_DIR)/1_synth_worst_$name.rpt
  set report [open $file w]
  puts $report "ten worst endpoints to $name"
  close $report
  if {[llength $pins] > 0 && [catch {
    report_checks -path_delay max -to $pins -group_path_count 10 -endpoint_path_count 1 \
      -sort_by_slack -format summary >> $file
  } message]} {
    write_failure $file $message
  }
}

# S4 loop at product size, from the queue-row and class-state RAMs through the class pick
# to the link RAM, across the queue manager and the class scheduler
set file $::env(REPORTS_DIR)/1_synth_s4_loop.rpt
set report [open $file w]
puts $report "S4 loop"
close $report
if {[catch {
  set loop_cells [dict create]
  set loop_pins {}
  foreach pin $macro_pins {
    set cell [get_cells -of_objects $pin]
    set name [get_full_name $cell]
    if {[string match *u_qm*u_link_ram* $name]} {
      lappend loop_pins $pin
    } elseif {[string match *u_qm*u_row_ram* $name] ||
              [string match *u_class_sched*u_state_ram* $name]} {
      dict set loop_cells $name $cell
    }
  }
  set loop_cells [dict values $loop_cells]
  if {[llength $loop_cells] == 0 || [llength $loop_pins] == 0} {
    error "no source macros ([llength $loop_cells]) or link RAM pins ([llength $loop_pins])"
  }
  report_checks -path_delay max -from $loop_cells -to $loop_pins \
    -fields {fanout} >> $file
} message]} {
  write_failure $file $message
}
