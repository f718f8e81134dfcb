# one clock for the line, client and register sides; ASAP7 times are in ps
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# The neighbours (DSP, client, register host and the other units of kb_top) launch and
# capture on the same clock and take up to 30% of the cycle outside the block. Their
# inputs must hold for 20 ps after the edge at their flops. Their outputs can change
# 30 ps after it, because some unit-to-unit paths have no logic between two flops and the
# fastest flop of the fast-corner library (DFFHQNx1 in asap7sc7p5t_SEQ_RVT_FF_nldm_220123,
# CLK to QN) switches 32.2 ps after its clock at the smallest slew and load of its table.
# The slow corner's flops are slower, so the same figure holds at both corners.
# They sit on the same clock tree as the block, so that edge reaches their flops a clock
# insertion delay after the clock root, as it reaches the block's own flops once its tree
# is built. The port delays are therefore taken from the clock pin of one register of the
# block: with an ideal clock (synthesis, placement) that pin sees the edge at the root,
# and with the propagated clock after the tree is built it sees the insertion delay of
# that corner. Measured from the root instead, an input into a register would need hold
# buffers for the whole insertion delay of the tree (kb_out: 7,582 of them and still
# -162.5 ps), and an output would have that delay added to its setup path.
set port_max [expr {0.3 * $clk_period}]
set input_min 30
set output_min -20
set neighbour_clock [lindex [all_registers -clock_pins] 0]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $port_max -reference_pin $neighbour_clock $inputs
set_input_delay -min $input_min -reference_pin $neighbour_clock $inputs
set_output_delay -max $port_max -reference_pin $neighbour_clock [all_outputs]
set_output_delay -min $output_min -reference_pin $neighbour_clock [all_outputs]

# no timing exceptions
