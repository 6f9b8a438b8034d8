# times in ps, the unit of the asap7 libraries
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Jitter of the 320 MHz source and the skew that the clock tree estimate leaves out are covered
# by 50 ps at setup. Hold keeps 10 ps against the same skew.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# port budget
# The far side of every port is given one third of the period at the slow corner, the same as
# the top-level budget in khb.sdc, so a path between a port and a register of the unit keeps two
# thirds and a path from port to port one third. This times the paths of the unit alone. Several
# paths cross three or four units with no register between them, and only the flat layout of
# khb_top (KHB_UNIT=top) times those.
set port_max 1040

# The fastest neighbouring register (DFFHQN at the fast corner) switches about 34 ps after the
# edge, and no wire delay is credited, so an input can change 30 ps after the edge.
set input_min 30

# A neighbouring register holds for less than 10 ps at the fast corner and no wire delay is
# credited, so an output must stay stable for 10 ps after the edge.
set output_min -10

# Port delays count from the clock at a register of this unit, not at its clock port. The
# neighbouring registers hang on the same balanced tree in khb_top, so their edge comes with the
# same insertion delay, and counting from the clock port would charge that delay to every hold
# check on an input.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -reference_pin $reference -max $port_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $port_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_min [all_outputs]
