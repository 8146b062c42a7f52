`verilator_config
// The package holds constants for every unit, and no single module uses all of them
lint_off -rule UNUSEDPARAM -file "*/fsh_pkg.sv"
