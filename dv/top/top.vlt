`verilator_config
// Count line coverage in the RTL only
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/chk/*"
coverage_off -file "*dv/spec/*"
coverage_off -file "*dv/macros/*"
