// ============================================================================
// wjr_slice_lint.vlt : Lint waivers for the slice-only lint run
// ============================================================================

`verilator_config

// The shared package serves every unit, so a lint of the slice alone leaves
// most of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/wjr_lbist_pkg.sv"
