`verilator_config
// ============================================================================
// coverage.vlt : code left out of line and branch coverage
// ============================================================================

// testbench, generated test suites and bound checkers
coverage_off -file "*/dv/*"
coverage_off -file "*/build/*"
coverage_off -file "*_chk.sv"
