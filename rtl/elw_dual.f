-GNUM_CHANNELS=2
-f rtl/elw_core.f
