+incdir+rtl
+define+CHB_PNR
-f rtl/chb_rtl.f
