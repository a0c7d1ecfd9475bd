+incdir+rtl
+define+CHB_NO_PACKING
-f rtl/chb_rtl.f
