rtl/egr/cvy_egr_can_chk.sv
rtl/egr/cvy_egr_can_dec_chk.sv
rtl/egr/cvy_egr_can_queue_chk.sv
rtl/egr/cvy_egr_chk.sv
rtl/egr/cvy_egr_eth_chk.sv
rtl/egr/cvy_egr_eth_dec_chk.sv
rtl/egr/cvy_egr_eth_fetch_chk.sv
rtl/egr/cvy_egr_eth_fifo_chk.sv
rtl/egr/cvy_egr_eth_align_chk.sv
rtl/egr/cvy_egr_eth_out_chk.sv
rtl/egr/cvy_egr_eth_queue_chk.sv
rtl/egr/cvy_egr_pack_chk.sv
rtl/egr/cvy_egr_rdarb_chk.sv
rtl/egr/cvy_egr_decmerge_chk.sv
