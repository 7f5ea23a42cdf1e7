rtl/rel/cvy_rel_fifo.v
rtl/rel/cvy_rel_tree.v
rtl/rel/cvy_rel_queue.v
rtl/rel/cvy_rel_group.v
rtl/rel/cvy_rel.v
