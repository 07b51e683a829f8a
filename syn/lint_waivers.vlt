// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The core reset pin clears the clock mux asynchronously, because the tester
// clock may be stopped, and is also sampled by the core reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/top/wjr_lbist_*.sv" -match "*'i_core_rst_n'*"

// Package constants are shared by the RTL, the register header and the
// testbenches, and each build uses only a subset of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// The sequencer and slice outputs left open in the core feed the snapshot
// store and checkpoint compare, which are not built yet, and the unfolded
// compactor output is for unit tests. The functional reset domain is not
// reported in the status.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv"
