// ============================================================================
// wjr_coverage.vlt : Code left out of the coverage build
// ============================================================================

`verilator_config

// Testbench and reference model
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/model/*"

// The fixture core is a test partition, not shipped RTL
coverage_off -file "*rtl/fixture/*"
