+incdir+rtl
-f rtl/chb_rtl.f
