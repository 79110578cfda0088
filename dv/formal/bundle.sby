[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_sync_2ff.sv elw_reset_sync.sv elw_reset_handshake.sv elw_crossing_reset.sv elw_sync_bundle.sv elw_steady_props.sv elw_sync_bundle_props.sv formal_reset_start.sv formal_bundle.sv --top formal_bundle
prep -top formal_bundle
memory_map
opt -fast

[files]
../../rtl/elw_assert.svh
../../rtl/elw_sync_2ff.sv
../../rtl/elw_reset_sync.sv
../../rtl/elw_reset_handshake.sv
../../rtl/elw_crossing_reset.sv
../../rtl/elw_sync_bundle.sv
elw_formal.svh
elw_steady_props.sv
elw_sync_bundle_props.sv
formal_reset_start.sv
formal_bundle.sv
