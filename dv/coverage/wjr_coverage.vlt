// ============================================================================
// wjr_coverage.vlt : Code left out of the coverage build
// ============================================================================

`verilator_config

// Testbench and reference model
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"

// The fixture core is a test partition, not shipped RTL
coverage_off -file "rtl/fixture/*"
coverage_off -file "*/rtl/fixture/*"
