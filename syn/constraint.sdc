# The flow takes the period for ABC from the line that sets clk_period, so the name
# must stay.
set clk_period 2500
set input_max 1000
set input_min 100
set output_max 1000
set output_min -100

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# PORT DELAYS
# A negative minimum output delay is the time for which a run keeps its outputs
# stable after the clock. It equals the minimum input delay, so a receiving run
# never assumes a later change than its driver guarantees.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk_i $data_inputs
set_input_delay -min $input_min -clock clk_i $data_inputs
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# RESET
# rst_ni only reaches the asynchronous clear of the two synchronizer flops, so its
# delays above cover their recovery and removal checks. The synchronized reset
# then drives every other clear pin from one flop and is timed as recovery and
# removal only after placement, once the flow has buffered it. In a unit run rst_ni
# stands for that synchronized reset and reaches every clear pin itself.

# UNIT BUDGETS
# A unit laid out alone sees its neighbors only through its port delays. The
# defaults above hold where a flop drives the port on the far side, through at
# most a small decode, or captures it within a few gates. A path with logic on both
# sides is split below, with the input delay of each receiving port equal to the
# period less the output delay of the port that drives it, so the runs together
# time the whole path. Where one port takes several drivers, the latest sets its
# delay. Nothing but wires and the phase flops, which the runs hold, lies between
# the runs.
#   Phase: every run whose unit takes the phase holds the flop that drives it at the
#   top, so no phase port is budgeted there. The shaper levels take theirs from a
#   flop of the shaper control.
#   Early inputs: a flop output that logic reads early in the cycle is driven by
#   500 ps and taken at 500 ps. A unit run measured 343 ps from the clock to a
#   flop's output pin (clock tree, flop and output buffer). These are the control
#   register, the pause levels, the intake start, the S4 answer, the credit answer
#   and the activation hold.
#   S3 request: the node scheduler drives it by 1,500 ps, 1,000 ps after the S4
#   answer. The queue manager and the class scheduler only address a RAM or load a
#   flop behind it.
#   S4 loop: queue-row RAM to row_o by 660 ps, class pick by 2,100 ps, then the link
#   RAM address and setup, which the synthesis segments (610, 1,347 and 296 ps) fit.
#   The class pick took 1,410 ps from row_i to link_req_o in its layout run, so the
#   split after the queue-row RAM sits at 660 ps rather than 700 ps.
#   S5 checks: the node scheduler drives the credit check, the shaper check valid,
#   the kill and the squash by 1,300 ps, 800 ps after the S4 and credit answers. The
#   credit check ends at a flop in the port. The shaper check fields are wires from
#   s4_rsp_i and node flops, driven by 900 ps so that the level's check arithmetic
#   after the length has the rest of the cycle.
#   S5 shaper answer: the levels answer from flops by 500 ps, and the shaper control
#   folds the hold bits into the port result by 1,000 ps, which the node scheduler
#   captures in a flop. The subscriber and group bits reach the node directly and
#   share its port, which is taken at the later 1,000 ps.
#   Shaper events: a level offers its FIFO head by 600 ps (valid) and 750 ps (event),
#   the shaper control picks a level and offers the event by 900 and 1,050 ps, the
#   node scheduler answers ready by 1,650 ps, and the control passes ready to the
#   chosen level by 1,950 ps, where it ends at the FIFO pointers.
#   Shaper table entry: a level's answer leaves its E5 adders by 2,000 ps and is
#   selected into a control flop.
#   Shaper phase and init done: the levels take their phase from a flop of the
#   shaper control, and their init_done flops reach the control by 500 ps, whose AND
#   reaches the configuration unit by 1,000 ps.
#   Table answers: every unit drives its answer by 1,500 ps, and the configuration
#   unit selects among them and uses the result in the rest of the cycle. The
#   node's class write answer comes from its insertion channel and is captured
#   within a few gates in the class scheduler.
set unit_budgets {
  tu_qm_layout {
    output {row_o} 1840
    input {link_req_i link_req_valid_i} 2100
    input {s3_req_i s3_valid_i} 1500
  }
  tu_class_sched_layout {
    input {row_i} 660
    output {link_req_o link_req_valid_o} 400
    output {s4_rsp_o s4_valid_o} 2000
    input {s3_req_i s3_valid_i} 1500
    input {s4_kill_i s5_squash_i} 1300
    input {node_taken_i} 1500
    input {pause_i} 500
  }
  tu_node_sched_layout {
    input {s4_rsp_i s4_valid_i control_i pause_i} 500
    input {credit_ok_i} 500
    output {s3_req_o s3_valid_o} 1000
    output {s4_kill_o s5_squash_o} 1200
    output {activation_hold_o} 2000
    output {class_write_taken_o} 1000
    output {credit_check_o credit_charge_valid_o credit_hold_valid_o credit_hold_o} 1200
    output {shaper_check_o} 1600
    output {shaper_check_valid_o} 1200
    input {shaper_ok_i} 1000
    input {shaper_event_valid_i} 900
    input {shaper_event_i} 1050
    output {shaper_event_ready_o} 850
    output {commit_valid_o} 1500
  }
  tu_port_layout {
    input {credit_check_i credit_charge_valid_i credit_hold_valid_i credit_hold_i} 1300
    output {credit_ok_o pause_o} 2000
  }
  tu_cfg_layout {
    output {control_o start_o} 2000
    input {table_rsp_i table_rsp_valid_i} 1500
  }
  tu_shaper_layout {
    input {control_i} 500
    input {s3_req_i s3_valid_i} 1500
    input {check_i} 900
    input {check_valid_i s5_squash_i} 1300
    output {ok_o init_done_o} 1500
    output {event_valid_o} 1600
    output {event_o} 1450
    input {event_ready_i} 1650
  }
  tu_shaper_control_layout {
    input {control_i} 500
    input {subscriber_init_done_i group_init_done_i port_init_done_i} 500
    output {init_done_o} 1500
    input {port_ok_i subscriber_hold_i group_hold_i port_hold_i} 500
    output {port_ok_o} 1500
    input {subscriber_event_valid_i group_event_valid_i} 600
    input {subscriber_event_i group_event_i} 750
    output {event_valid_o} 1600
    output {event_o} 1450
    input {event_ready_i} 1650
    output {subscriber_event_ready_o group_event_ready_o} 550
    input {subscriber_table_entry_i group_table_entry_i port_table_entry_i} 2000
    output {level_phase_o} 2000
  }
  tu_shaper_level_layout {
    input {phase_i overhead_i batch_i} 500
    output {init_done_o} 2000
    input {dec_valid_i dec_node_i} 1500
    input {check_length_i} 900
    input {check_valid_i squash_i} 1300
    output {ok_o hold_o} 2000
    output {event_valid_o} 1900
    output {event_o} 1750
    input {event_ready_i} 1950
    output {table_entry_o} 500
  }
  tu_admit_layout {
    input {control_i start_i activation_hold_i} 500
    output {enq_valid_o discard_valid_o stat_valid_o meter_req_valid_o map_req_valid_o} 1500
  }
}

if {[info exists ::env(DESIGN_NAME)] && [dict exists $unit_budgets $::env(DESIGN_NAME)]} {
  foreach {direction names delay} [dict get $unit_budgets $::env(DESIGN_NAME)] {
    foreach name $names {
      set ports [get_ports $name]
      if {[llength $ports] == 0} {
        error "$::env(DESIGN_NAME) has no port $name for its budget"
      }
      set_${direction}_delay -max $delay -clock clk_i $ports
    }
  }
}
