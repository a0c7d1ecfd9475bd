+incdir+rtl
+define+CHB_NO_PACKING
+define+CHB_NO_MULTICAST
-f rtl/chb_rtl.f
