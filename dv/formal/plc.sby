[tasks]
prove : default
cover

[options]
prove: mode bmc
prove: depth 45
cover: mode cover
cover: depth 45
cover: skip 42
vcd_sim on

[engines]
prove: smtbmc --nopresat bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_ram_1rw.sv elw_ram_1r1w.sv elw_fifo_sync.sv elw_plc_steps.sv elw_plc_table.sv elw_plc_check.sv elw_plc_gaps.sv elw_plc_reserve.sv elw_plc_sweep.sv elw_plc_appends.sv elw_plc_cursor.sv elw_plc_merge.sv elw_plc.sv elw_plc_props.sv formal_frames.sv formal_plc.sv --top formal_plc
prep -top formal_plc
memory_map
opt -fast

[files]
elw_pkg.sv ../../build/formal/elw_pkg.sv
../../rtl/elw_assert.svh
../../rtl/elw_ram_1rw.sv
../../rtl/elw_ram_1r1w.sv
../../rtl/elw_fifo_sync.sv
../../rtl/elw_plc_steps.sv
../../rtl/elw_plc_table.sv
../../rtl/elw_plc_check.sv
../../rtl/elw_plc_gaps.sv
../../rtl/elw_plc_reserve.sv
../../rtl/elw_plc_sweep.sv
../../rtl/elw_plc_appends.sv
../../rtl/elw_plc_cursor.sv
../../rtl/elw_plc_merge.sv
../../rtl/elw_plc.sv
elw_formal.svh
elw_plc_props.sv
formal_frames.sv
formal_plc.sv
