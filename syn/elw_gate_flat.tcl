# Flat gate-level netlist for Verilator

yosys -import

set netlist $::env(ELW_NETLIST)
set cells $::env(ELW_GATE_CELLS)
set plain_flops $::env(ELW_GATE_PLAIN_FLOPS)
set boxed_flops $::env(ELW_GATE_BOXED_FLOPS)
set macro_libs $::env(ELW_MACRO_LIBS)
set out $::env(ELW_GATE_FLAT)

# Read the flops with asynchronous pins and the macros as black boxes
foreach file $boxed_flops {
  read_verilog -lib $file
}
foreach lib $macro_libs {
  read_liberty -lib $lib
}

# Read the cells, the plain flop models and the netlist
puts "gate flat: reading the cells and $netlist"
read_verilog $cells
foreach file $plain_flops {
  read_verilog $file
}
read_verilog $netlist
hierarchy -check -top elw_top
tee -q -o $out.cells_in.txt stat -top elw_top

# Turn the always block of each plain flop model into a flop
yosys proc

# Hide the names inside the cells and drop the source attributes. This saves
# memory and time in flatten and changes no logic.
yosys rename -hide *_ASAP7_75t_R/w:*
setattr -unset src *
setattr -unset src w:*

# Flatten the cells and the plain flops into the top
puts "gate flat: flattening"
flatten -noscopeinfo

# Remove unloaded gates and flops and unused wires only. Anything more would
# change the logic of the cells.
opt_clean -purge
tee -q -o $out.cells_out.txt stat -top elw_top

# Write the flat top
write_verilog -noattr $out
puts "gate flat: written to $out"
