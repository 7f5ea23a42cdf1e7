-f rtl/egr/egr.f
-f rtl/egr/egr_chk.f
