+define+KK_CHANNELS=13
+define+KK_REGION=2048
-f rtl/kk_fel.f
