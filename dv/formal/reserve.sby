[tasks]
prove : default
entries
cover
fault

[options]
prove: mode prove
prove: depth 1
entries: mode prove
entries: depth 1
cover: mode cover
cover: depth 20
fault: mode bmc
fault: depth 16

[engines]
prove: smtbmc bitwuzla
entries: smtbmc bitwuzla
cover: smtbmc yices
fault: smtbmc bitwuzla

[script]
~fault: read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_fifo_sync.sv elw_plc_gaps.sv elw_plc_reserve.sv elw_plc_reserve_props.sv formal_reserve.sv --top formal_reserve
fault: read_slang -DSYNTHESIS -DELW_FORMAL -DELW_FAULT_SEARCH -I. elw_pkg.sv elw_fifo_sync.sv elw_plc_gaps.sv elw_plc_reserve.sv elw_plc_reserve_props.sv formal_reserve.sv --top formal_reserve
prep -top formal_reserve
memory_map
opt -fast

[files]
~entries: elw_pkg.sv ../../build/formal/elw_pkg.sv
entries: elw_pkg.sv ../../build/formal/elw_pkg_entries.sv
../../rtl/elw_assert.svh
../../rtl/elw_fifo_sync.sv
../../rtl/elw_plc_gaps.sv
../../rtl/elw_plc_reserve.sv
elw_formal.svh
elw_plc_reserve_props.sv
formal_reserve.sv
