+incdir+rtl
+define+CHB_NO_MULTICAST
-f rtl/chb_rtl.f
