rtl/rel/cvy_rel_fifo.v
rtl/rel/cvy_rel_free.v
rtl/rel/cvy_rel_release.v
rtl/rel/cvy_rel_tree.v
rtl/rel/cvy_rel_cal.v
rtl/rel/cvy_rel.v
