+define+KK_CHANNELS=8
+define+KK_REGION=512
-f rtl/kk_fel.f
