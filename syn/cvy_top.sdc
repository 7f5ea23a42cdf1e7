set clock_period 1667

create_clock -name clk -period $clock_period [get_ports clk]

# port budgets
# Every port meets registered logic of a neighbouring block on the same
# clock, so the outside path is given 30% of the period at most and none at
# least.
set port_max [expr {0.3 * $clock_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $port_max $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $port_max [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# reset
# rst_n only reaches the asynchronous pins of the reset synchronizer
set_false_path -from [get_ports rst_n]
# Synthesis times data pins only, because the synchronized reset is
# unbuffered before placement. Layout times recovery and removal unit by
# unit, and this file is not used there.
set_false_path -to [all_registers -async_pins]
