+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/ing/ing.f
-f rtl/buf/buf.f
-f rtl/lkp/lkp.f
-f rtl/sta/sta.f
-f rtl/rel/rel.f
-f rtl/egr/egr.f
-f rtl/csr/csr.f
-f rtl/mac/mac.f
rtl/top/cvy_top.v
