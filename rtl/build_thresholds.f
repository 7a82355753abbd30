+define+KK_LOCK=4
+define+KK_UNLOCK=4
+define+KK_WINDOW=16
-f rtl/kk_fel.f
