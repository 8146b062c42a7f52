`verilator_config
// Count line coverage in the RTL only, which keeps the testbench's C++ smaller
coverage_off -file "*dv/unit/hot/*"
