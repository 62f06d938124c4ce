-f rtl/lib/macro/macro.f
-f rtl/dpk_syn.f
