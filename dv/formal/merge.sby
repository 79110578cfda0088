[tasks]
prove : default
cover
fault

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16
fault: mode bmc
fault: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
fault: smtbmc bitwuzla

[script]
~fault: read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_fifo_sync.sv elw_plc_merge.sv elw_plc_merge_props.sv formal_merge.sv --top formal_merge
fault: read_slang -DSYNTHESIS -DELW_FORMAL -DELW_FAULT_SEARCH -I. elw_pkg.sv elw_fifo_sync.sv elw_plc_merge.sv elw_plc_merge_props.sv formal_merge.sv --top formal_merge
prep -top formal_merge
memory_map
opt -fast

[files]
elw_pkg.sv ../../build/formal/elw_pkg.sv
../../rtl/elw_assert.svh
../../rtl/elw_fifo_sync.sv
../../rtl/elw_plc_merge.sv
elw_formal.svh
elw_plc_merge_props.sv
formal_merge.sv
