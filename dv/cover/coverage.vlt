// =============================================================================
// coverage.vlt : line and branch coverage of the RTL only
// =============================================================================

`verilator_config

// Testbench code
coverage_off -file "*/dv/top/*"
coverage_off -file "*/dv/model/*"
coverage_off -file "*/dv/unit/*"
coverage_off -file "dv/top/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/unit/*"
