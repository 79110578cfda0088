+incdir+rtl
rtl/elw_pkg.sv
rtl/elw_ram_1r1w.sv
rtl/elw_fifo_sync.sv
rtl/elw_brx_pkg.sv
rtl/elw_brx_table.sv
rtl/elw_brx_track.sv
rtl/elw_brx_arm.sv
rtl/elw_brx_slots.sv
rtl/elw_brx_result.sv
rtl/elw_brx.sv
dv/unit/brx/tb_brx.sv
+incdir+dv/formal
dv/formal/elw_brx_slots_props.sv
