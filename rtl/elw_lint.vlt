`verilator_config

// Package constants serve every unit, so each unit leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*/elw_pkg.sv"

// Assertions sample the asynchronous reset synchronously through disable iff
lint_off -rule SYNCASYNCNET

// Field names such as queue clash only with C++ words, which Verilator renames
lint_off -rule SYMRSVDWORD
