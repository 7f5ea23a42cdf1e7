rtl/rel/cvy_rel_fifo.v
rtl/rel/cvy_rel_tree.v
rtl/rel/cvy_rel_cal.v
rtl/rel/cvy_rel.v
