-f rtl/elw_common.f
rtl/elw_map_reader.sv
rtl/elw_map_track.sv
rtl/elw_map_port.sv
rtl/elw_map_events.sv
rtl/elw_map_emit.sv
rtl/elw_map_replay.sv
rtl/elw_map.sv
dv/unit/map/tb_map.sv
+incdir+dv/formal
dv/formal/elw_map_props.sv
