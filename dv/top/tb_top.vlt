`verilator_config

// Only the signals that the testbench touches are public, and a test that
// reads another internal signal must add it here. With --public-flat-rw every
// net could be written from outside, so all logic behind it was evaluated
// again after each write and most optimization stopped.

// ports, sampled
public_flat_rd -module "tb_top" -var "*"

// ports and time base, driven
public_flat_rw -module "tb_top" -var "clk"
public_flat_rw -module "tb_top" -var "rst_n"
public_flat_rw -module "tb_top" -var "eth*_rx_tdata"
public_flat_rw -module "tb_top" -var "eth*_rx_tkeep"
public_flat_rw -module "tb_top" -var "eth*_rx_tvalid"
public_flat_rw -module "tb_top" -var "eth*_rx_tlast"
public_flat_rw -module "tb_top" -var "eth*_rx_tuser"
public_flat_rw -module "tb_top" -var "eth*_tx_tready"
public_flat_rw -module "tb_top" -var "can_rx_valid"
public_flat_rw -module "tb_top" -var "can_rx_data"
public_flat_rw -module "tb_top" -var "can_rx_last"
public_flat_rw -module "tb_top" -var "can_rx_id"
public_flat_rw -module "tb_top" -var "can_rx_ide"
public_flat_rw -module "tb_top" -var "can_rx_fdf"
public_flat_rw -module "tb_top" -var "can_rx_brs"
public_flat_rw -module "tb_top" -var "can_rx_esi"
public_flat_rw -module "tb_top" -var "can_rx_dlc"
public_flat_rw -module "tb_top" -var "can_rx_stamp"
public_flat_rw -module "tb_top" -var "can_tx_ready"
public_flat_rw -module "tb_top" -var "apb_psel"
public_flat_rw -module "tb_top" -var "apb_penable"
public_flat_rw -module "tb_top" -var "apb_pwrite"
public_flat_rw -module "tb_top" -var "apb_paddr"
public_flat_rw -module "tb_top" -var "apb_pwdata"
public_flat_rw -module "tb_top" -var "apb_pstrb"
public_flat_rw -module "tb_top" -var "apb_pprot"
public_flat_rw -module "tb_top" -var "time_step"
public_flat_rw -module "tb_top" -var "time_load*"

// commit, outcome and enqueue watch of the release tests
public_flat_rd -module "cvy_top" -var "sta_ev_*"
public_flat_rd -module "cvy_top" -var "sta_out_*"
public_flat_rd -module "cvy_top" -var "rel_enq_*"

// the scenarios look up the MAC unit's scope to tell whether it is built in
public_flat_rd -module "cvy_mac" -var "clk"
