-f rtl/mth.f
