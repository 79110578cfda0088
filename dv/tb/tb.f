-f dv/tb/bench.f
dv/tb/elw_tb_cover.sv
dv/common/elw_crossing_monitor.sv
+incdir+dv/formal
dv/formal/elw_plc_props.sv
dv/formal/elw_plc_merge_props.sv
dv/formal/elw_plc_appends_props.sv
dv/formal/elw_plc_reserve_props.sv
dv/formal/elw_map_props.sv
dv/formal/elw_steady_props.sv
dv/formal/elw_fifo_async_props.sv
dv/formal/elw_sync_bundle_props.sv
dv/formal/elw_brx_slots_props.sv
