+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_sync_2ff.sv
rtl/elw_reset_sync.sv
rtl/elw_sync_3ff.sv
rtl/elw_reset_handshake.sv
rtl/elw_crossing_reset.sv
rtl/elw_sync_toggle.sv
rtl/elw_sync_bundle.sv
rtl/elw_fifo_async.sv
rtl/elw_clock_gate.sv
+incdir+dv/formal
dv/formal/elw_steady_props.sv
dv/formal/elw_fifo_async_props.sv
dv/formal/elw_sync_bundle_props.sv
dv/common/elw_crossing_monitor.sv
dv/unit/cdc/tb_cdc_pkg.sv
dv/unit/cdc/tb_cdc_fifo.sv
dv/unit/cdc/tb_cdc_bundle.sv
dv/unit/cdc/tb_cdc_pulse.sv
dv/unit/cdc/tb_cdc.sv
