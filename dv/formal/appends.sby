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
~fault: read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_plc_gaps.sv elw_plc_appends.sv elw_plc_appends_props.sv formal_appends.sv --top formal_appends
fault: read_slang -DSYNTHESIS -DELW_FORMAL -DELW_FAULT_SEARCH -I. elw_pkg.sv elw_plc_gaps.sv elw_plc_appends.sv elw_plc_appends_props.sv formal_appends.sv --top formal_appends
prep -top formal_appends
memory_map
opt -fast

[files]
elw_pkg.sv ../../build/formal/elw_pkg.sv
../../rtl/elw_assert.svh
../../rtl/elw_plc_gaps.sv
../../rtl/elw_plc_appends.sv
elw_formal.svh
elw_plc_appends_props.sv
formal_appends.sv
