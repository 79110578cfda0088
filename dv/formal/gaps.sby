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
fault: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
fault: smtbmc bitwuzla

[script]
~fault: read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_plc_gaps.sv elw_plc_gaps_props.sv formal_gaps.sv --top formal_gaps
fault: read_slang -DSYNTHESIS -DELW_FORMAL -DELW_FAULT_SEARCH -I. elw_pkg.sv elw_plc_gaps.sv elw_plc_gaps_props.sv formal_gaps.sv --top formal_gaps
prep -top formal_gaps
memory_map
opt -fast

[files]
elw_pkg.sv ../../build/formal/elw_pkg.sv
../../rtl/elw_assert.svh
../../rtl/elw_plc_gaps.sv
elw_formal.svh
elw_plc_gaps_props.sv
formal_gaps.sv
