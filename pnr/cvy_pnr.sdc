set clock_period 1667

create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
# A unit's ports face registers of its neighbours on the same clock. The
# outside part of a path gets at most 30% of the period, as in synthesis.
set port_max [expr {0.3 * $clock_period}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $port_max $inputs
set_output_delay -clock clk -max $port_max [all_outputs]

# hold split between neighbours
# The register that drives an input sits behind a clock tree of its own, so
# its data changes no earlier than tree_latency after the ideal edge. Every
# output must hold its value that long in return, so the two minimums add up
# to zero and the driver and the receiver together still cover the skew
# between their trees. The value is below the earliest output change of the
# units at the fast corner (195 ps), so a driver seldom has buffers to add.
set tree_latency 150
set data_inputs [delete_from_list $inputs [get_ports rst_n]]
set_input_delay -clock clk -min $tree_latency $data_inputs
set_output_delay -clock clk -min [expr {-$tree_latency}] [all_outputs]

# rst_n of a unit comes from the reset synchronizer of the top, so it is
# timed like data, recovery and removal included. It keeps a minimum of 0,
# because the synchronizer is not laid out with this split.
set_input_delay -clock clk -min 0 [get_ports rst_n]
