-f rtl/kk_fel.f
