-GNUM_CHANNELS=1
-f rtl/elw_core.f
