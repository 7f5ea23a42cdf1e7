set clock_period 1667

create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
# A unit's ports face registers of its neighbours on the same clock. The
# outside part of a path gets at most 30% of the period, as in synthesis.
set port_max [expr {0.3 * $clock_period}]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $port_max $inputs
set_output_delay -clock clk -max $port_max [all_outputs]

# The minimum of 0 on both sides splits hold between neighbours: a driving
# unit keeps its outputs until the clock edge, and the receiving unit covers
# its own clock tree latency with hold buffers behind its inputs.
set_input_delay -clock clk -min 0 $inputs
set_output_delay -clock clk -min 0 [all_outputs]

# rst_n of a unit comes from the reset synchronizer of the top, so it is
# timed like data, recovery and removal included.
