rtl/rel/cvy_rel.v
