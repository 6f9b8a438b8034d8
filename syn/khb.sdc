# times in ps, the unit of the libraries
create_clock -name clk -period 3125 [get_ports clk]

# port budget
# Every port is launched or captured by a register of a neighbouring block on the same clock.
# That register and the route to it are given one third of the period at the slow corner, so a
# path between a port and an internal register keeps two thirds and a path from port to port
# keeps one third.
set port_max 1040

# The fastest neighbouring register (DFFHQN at the fast corner) switches about 34 ps after the
# edge and no wire delay is credited, so an input can change 30 ps after the edge.
set input_min 30

# A neighbouring register holds for less than 10 ps at the fast corner and no wire delay is
# credited, so an output must stay stable for 10 ps after the edge.
set output_min -10

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $port_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $port_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
