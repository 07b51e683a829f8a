// ============================================================================
// wjr_coverage.vlt : Code left out of the coverage build
// ============================================================================

`verilator_config

// Testbench and reference model
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/model/*"

// Cover modules and the std package of the simulator. This drops their line
// and branch points only, so their cover statements and covergroups still
// count. The report reads the line and branch points of the shipped RTL alone.
coverage_off -file "*dv/coverage/*"
coverage_off -file "*verilated_std.sv"

// The fixture core is a test partition, not shipped RTL
coverage_off -file "*rtl/fixture/*"
