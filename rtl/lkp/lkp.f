rtl/lkp/cvy_lkp.v
rtl/lkp/cvy_lkp_exact.v
rtl/lkp/cvy_lkp_tern.v
rtl/lkp/cvy_lkp_dflt.v
