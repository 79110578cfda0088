+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_sync_2ff.sv
rtl/elw_reset_sync.sv
rtl/elw_sync_toggle.sv
rtl/elw_sync_bundle.sv
rtl/elw_fifo_async.sv
rtl/elw_clock_gate.sv
dv/unit/cdc/tb_cdc_fifo.sv
dv/unit/cdc/tb_cdc_bundle.sv
dv/unit/cdc/tb_cdc_pulse.sv
dv/unit/cdc/tb_cdc.sv
