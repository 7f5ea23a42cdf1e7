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

# block pins
# Ports that the top wires to the block's own pins, directly or through the
# handshake gates of the frame counters, keep the block's minimum of 0,
# because the interface specification gives the SoC no hold requirement. An
# output that also feeds another unit keeps the split.
set pin_inputs {
  cvy_ing {eth_rx_tdata eth_rx_tkeep eth_rx_tvalid eth_rx_tlast eth_rx_tuser
           can_rx_valid can_rx_data can_rx_last can_rx_id can_rx_ide can_rx_fdf
           can_rx_brs can_rx_esi can_rx_dlc can_rx_stamp time_ns time_frac time_step}
  cvy_egr {eth_tx_tready can_tx_ready time_ns time_step}
  cvy_rel {time_ns}
  cvy_csr {apb_psel apb_penable apb_pwrite apb_paddr apb_pwdata apb_pstrb apb_pprot
           time_ns time_step eth_rx_beat eth_rx_last eth_rx_keep eth_tx_beat
           can_rx_beat can_rx_last can_rx_dlc can_rx_fdf can_tx_beat}
}
set pin_outputs {
  cvy_egr {eth_tx_tdata can_tx_data can_tx_id can_tx_ide can_tx_brs can_tx_esi}
  cvy_csr {apb_pready apb_prdata apb_pslverr irq}
}
set unit [current_design]
if {[dict exists $pin_inputs $unit]} {
  set_input_delay -clock clk -min 0 [get_ports [dict get $pin_inputs $unit]]
}
if {[dict exists $pin_outputs $unit]} {
  set_output_delay -clock clk -min 0 [get_ports [dict get $pin_outputs $unit]]
}

# reset
# rst_n of a unit comes from the reset synchronizer in the register unit, so
# it is timed like data, recovery and removal included, with a minimum of 0.
set_input_delay -clock clk -min 0 [get_ports rst_n]

# The register unit takes the block's rst_n into its synchronizer and drives
# the synchronized reset to every other unit. Its output budget leaves the
# receiving units the input budget above, so the two add up to the clock.
if {$unit eq "cvy_csr"} {
  set_false_path -from [get_ports rst_n]
  set_output_delay -clock clk -max [expr {$clock_period - $port_max}] [get_ports rst_sync_n]
  set_output_delay -clock clk -min 0 [get_ports rst_sync_n]
}
