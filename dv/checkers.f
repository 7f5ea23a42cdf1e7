-f rtl/lib/lib_chk.f
-f rtl/ing/ing_chk.f
-f rtl/buf/buf_chk.f
-f rtl/lkp/lkp_chk.f
-f rtl/sta/sta_chk.f
-f rtl/rel/rel_chk.f
-f rtl/egr/egr_chk.f
-f rtl/csr/csr_chk.f
-f rtl/mac/mac_chk.f
