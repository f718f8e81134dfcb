# one clock for the line, client and register sides; ASAP7 times are in ps
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# The neighbours (DSP, client and register host) launch and capture on the same clock
# and take up to 30% of the cycle outside the block. Their outputs change no earlier
# than 50 ps after the edge at their flops, and their inputs must hold for 20 ps after it.
# They sit on the same clock tree as the block, so that edge reaches their flops a clock
# insertion delay after the clock root, as it reaches the block's own flops once its tree
# is built. The port delays are therefore taken from the clock pin of one register of the
# block: with an ideal clock (synthesis, placement) that pin sees the edge at the root,
# and with the propagated clock after the tree is built it sees the insertion delay of
# that corner. Measured from the root instead, an input into a register would need hold
# buffers for the whole insertion delay of the tree (kb_out: 7,582 of them and still
# -162.5 ps), and an output would have that delay added to its setup path.
set port_max [expr {0.3 * $clk_period}]
set input_min 50
set output_min -20
set neighbour_clock [lindex [all_registers -clock_pins] 0]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max -reference_pin $neighbour_clock $inputs
set_input_delay -min $input_min -reference_pin $neighbour_clock $inputs
set_output_delay -max $port_max -reference_pin $neighbour_clock [all_outputs]
set_output_delay -min $output_min -reference_pin $neighbour_clock [all_outputs]

# no timing exceptions
