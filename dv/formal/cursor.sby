[tasks]
prove : default
cover
fault
wide

[options]
prove: mode prove
prove: depth 1
wide: mode prove
wide: depth 1
cover: mode cover
cover: depth 12
fault: mode bmc
fault: depth 14

[engines]
prove: smtbmc bitwuzla
wide: smtbmc bitwuzla
cover: smtbmc yices
fault: smtbmc bitwuzla

[script]
~fault: read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_fifo_sync.sv elw_plc_cursor.sv elw_plc_cursor_props.sv formal_cursor.sv --top formal_cursor
fault: read_slang -DSYNTHESIS -DELW_FORMAL -DELW_FAULT_SEARCH -I. elw_pkg.sv elw_fifo_sync.sv elw_plc_cursor.sv elw_plc_cursor_props.sv formal_cursor.sv --top formal_cursor
prep -top formal_cursor
memory_map
opt -fast

[files]
~wide: elw_pkg.sv ../../build/formal/elw_pkg_word.sv
wide: elw_pkg.sv ../../build/formal/elw_pkg.sv
../../rtl/elw_assert.svh
../../rtl/elw_fifo_sync.sv
../../rtl/elw_plc_cursor.sv
elw_formal.svh
elw_plc_cursor_props.sv
formal_cursor.sv
