+incdir+rtl
+incdir+dv/unit/plc
rtl/elw_pkg.sv
rtl/elw_ram_1rw.sv
rtl/elw_ram_1r1w.sv
rtl/elw_fifo_sync.sv
rtl/elw_plc_steps.sv
rtl/elw_plc_table.sv
rtl/elw_plc_check.sv
rtl/elw_plc_gaps.sv
rtl/elw_plc_reserve.sv
rtl/elw_plc_sweep.sv
rtl/elw_plc_appends.sv
rtl/elw_plc_cursor.sv
rtl/elw_plc_merge.sv
rtl/elw_plc.sv
dv/unit/plc/tb_plc.sv
+incdir+dv/formal
dv/formal/elw_plc_props.sv
dv/formal/elw_plc_gaps_props.sv
dv/formal/elw_plc_cursor_props.sv
dv/formal/elw_plc_merge_props.sv
dv/formal/elw_plc_appends_props.sv
