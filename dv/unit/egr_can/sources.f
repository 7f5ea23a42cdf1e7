rtl/egr/cvy_egr_can_queue.v
rtl/egr/cvy_egr_can_tx.v
rtl/egr/cvy_egr_can_dec.v
rtl/egr/cvy_egr_can.v
rtl/egr/cvy_egr_can_queue_chk.sv
rtl/egr/cvy_egr_can_dec_chk.sv
rtl/egr/cvy_egr_can_chk.sv
