-f rtl/mac/mac.f
-f rtl/mac/mac_chk.f
