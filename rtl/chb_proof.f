+incdir+rtl
+define+CHB_PROOF
-f rtl/chb_rtl.f
