# clock and port budget of the block
source [file join $::env(KHB_ROOT) syn khb.sdc]

# clock uncertainty of the unit layouts
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# The port delays of khb.sdc are set again from the clock at a register of the block, as in the
# unit layouts. The registers on the far side hang on the same balanced clock tree, and counting
# from the clock port would charge the insertion delay of the tree to every hold check on an
# input and to every setup check on an output.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock clk -reference_pin $reference -max $port_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $port_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_min [all_outputs]

# port drive and load
# The neighbouring blocks are not laid out, so every input is driven by a BUFx2 and every output
# sees 3.9 fF, the driver and load that the flow's synthesis assumes for ASAP7. An ideal driver
# would hide the slew and delay of the high-fanout inputs (rst_n, the column records).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
