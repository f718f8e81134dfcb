# one clock for the line, client and register sides; ASAP7 times are in ps
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# The neighbours (DSP, client and register host) launch and capture on the same clock
# and take up to 30% of the cycle outside the block. Their outputs change no earlier
# than 50 ps after the edge, and their inputs must hold for 20 ps after it.
set port_max [expr {0.3 * $clk_period}]
set input_min 50
set output_min -20
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# no timing exceptions
