[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_ram_1rw.sv elw_ram_1r1w.sv elw_fifo_sync.sv elw_map_reader.sv elw_map_track.sv elw_map_port.sv elw_map_events.sv elw_map_emit.sv elw_map_replay.sv elw_map.sv elw_map_props.sv formal_frames.sv formal_map.sv --top formal_map
prep -top formal_map
memory_map
opt -fast

[files]
elw_pkg.sv ../../build/formal/elw_pkg.sv
../../rtl/elw_assert.svh
../../rtl/elw_ram_1rw.sv
../../rtl/elw_ram_1r1w.sv
../../rtl/elw_fifo_sync.sv
../../rtl/elw_map_reader.sv
../../rtl/elw_map_track.sv
../../rtl/elw_map_port.sv
../../rtl/elw_map_events.sv
../../rtl/elw_map_emit.sv
../../rtl/elw_map_replay.sv
../../rtl/elw_map.sv
elw_formal.svh
elw_map_props.sv
formal_frames.sv
formal_map.sv
