-f rtl/buf/buf.f
-f rtl/buf/buf_chk.f
