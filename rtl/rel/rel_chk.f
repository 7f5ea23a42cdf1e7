rtl/rel/cvy_rel_chk.sv
