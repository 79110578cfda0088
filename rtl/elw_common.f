+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_ram_1rw.sv
rtl/elw_ram_1r1w.sv
rtl/elw_sync_2ff.sv
rtl/elw_reset_sync.sv
rtl/elw_sync_3ff.sv
rtl/elw_reset_handshake.sv
rtl/elw_crossing_reset.sv
rtl/elw_sync_toggle.sv
rtl/elw_sync_bundle.sv
rtl/elw_fifo_async.sv
rtl/elw_fifo_sync.sv
rtl/elw_axis_slice.sv
rtl/elw_clock_gate.sv
