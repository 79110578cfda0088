[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DELW_FORMAL -I. elw_pkg.sv elw_brx_pkg.sv elw_brx_arm.sv elw_brx_slots.sv elw_brx_slots_props.sv formal_brx.sv --top formal_brx
prep -top formal_brx
memory_map
opt -fast

[files]
../../rtl/elw_pkg.sv
../../rtl/elw_assert.svh
../../rtl/elw_brx_pkg.sv
../../rtl/elw_brx_arm.sv
../../rtl/elw_brx_slots.sv
elw_formal.svh
elw_brx_slots_props.sv
formal_brx.sv
