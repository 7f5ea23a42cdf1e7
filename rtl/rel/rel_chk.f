rtl/rel/cvy_rel_chk.sv
rtl/rel/cvy_rel_cal_chk.sv
rtl/rel/cvy_rel_fifo_chk.sv
