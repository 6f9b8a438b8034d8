# clock, uncertainty and port budget of the block
source [file join $::env(KHB_ROOT) syn khb.sdc]

# clock uncertainty of the unit layouts
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# port drive and load
# The neighbouring blocks are not laid out, so every input is driven by a BUFx2 and every output
# sees 3.9 fF, the driver and load that the flow's synthesis assumes for ASAP7. An ideal driver
# would hide the slew and delay of the high-fanout inputs (rst_n, the column records).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
