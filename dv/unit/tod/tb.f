+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_sync_2ff.sv
rtl/elw_reset_sync.sv
rtl/elw_sync_3ff.sv
rtl/elw_reset_handshake.sv
rtl/elw_crossing_reset.sv
rtl/elw_sync_bundle.sv
rtl/elw_tod.sv
dv/unit/tod/tb_tod.sv
