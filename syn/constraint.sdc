set clock_period 2500
set input_max 1000
set input_min 100
set output_max 1000
set output_min -20

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT DELAYS
# A negative minimum output delay is the hold time of the receiving flop.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock clk_i $data_inputs
set_input_delay -min $input_min -clock clk_i $data_inputs
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# RESET
# rst_ni only reaches the asynchronous clear of the two synchronizer flops, so its
# delays above cover their recovery and removal checks. The synchronized reset
# then drives every other clear pin from one flop and is timed as recovery and
# removal only after placement, once the flow has buffered it.
