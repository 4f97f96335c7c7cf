`verilator_config
// ============================================================================
// coverage.vlt : code left out of line and branch coverage
// ============================================================================

// The unit testbenches name the RTL through dv/unit/NAME/../../../rtl, so
// the testbench is matched by its own folders and file names, never by dv/.
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/model/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/dv/cover/*"
coverage_off -file "*/suite/ebl_test*.sv"
coverage_off -file "*/suite/ebl_suite_pkg.sv"
coverage_off -file "*_tb.sv"
coverage_off -file "*_tb_pkg.sv"
coverage_off -file "*_ref_pkg.sv"
coverage_off -file "*_vec_pkg.sv"
coverage_off -file "*_bfm.sv"
coverage_off -file "*.svh"
coverage_off -file "*_chk.sv"
