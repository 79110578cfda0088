[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_sync_2ff.sv elw_sync_3ff.sv elw_reset_sync.sv elw_reset_handshake.sv elw_crossing_reset.sv elw_fifo_async.sv elw_steady_props.sv elw_fifo_async_props.sv formal_reset_start.sv formal_fifo.sv --top formal_fifo
prep -top formal_fifo
memory_map
opt -fast

[files]
../../rtl/elw_assert.svh
../../rtl/elw_sync_2ff.sv
../../rtl/elw_sync_3ff.sv
../../rtl/elw_reset_sync.sv
../../rtl/elw_reset_handshake.sv
../../rtl/elw_crossing_reset.sv
../../rtl/elw_fifo_async.sv
elw_formal.svh
elw_steady_props.sv
elw_fifo_async_props.sv
formal_reset_start.sv
formal_fifo.sv
