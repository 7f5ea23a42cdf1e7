rtl/egr/cvy_egr_can_queue.v
rtl/egr/cvy_egr_can_tx.v
rtl/egr/cvy_egr_can_dec.v
rtl/egr/cvy_egr_can.v
rtl/egr/cvy_egr_eth_fifo.v
rtl/egr/cvy_egr_eth_late_fifo.v
rtl/egr/cvy_egr_eth_queue.v
rtl/egr/cvy_egr_pack.v
rtl/egr/cvy_egr_eth_fetch.v
rtl/egr/cvy_egr_eth_prep.v
rtl/egr/cvy_egr_eth_chunk.v
rtl/egr/cvy_egr_eth_align.v
rtl/egr/cvy_egr_eth_out.v
rtl/egr/cvy_egr_eth_dec.v
rtl/egr/cvy_egr_eth.v
rtl/egr/cvy_egr_rdarb.v
rtl/egr/cvy_egr_decmerge.v
rtl/egr/cvy_egr.v
