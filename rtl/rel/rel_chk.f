rtl/rel/cvy_rel_chk.sv
rtl/rel/cvy_rel_group_chk.sv
rtl/rel/cvy_rel_queue_chk.sv
rtl/rel/cvy_rel_fifo_chk.sv
