`verilator_config

// Coverage counts the RTL only. The testbenches, the behavioral macro models and the
// simulator's own class library are left out, so every line and branch figure is one of rtl/.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
