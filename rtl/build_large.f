+define+KK_CHANNELS=32
+define+KK_REGION=4096
-f rtl/kk_fel.f
