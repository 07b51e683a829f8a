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

// Outputs of units that no register reports and that only the unit and top
// testbenches observe: the domain of a functional reset or late clock, the
// sequencer's load, window and cycle statistics, and the unfolded compactor.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv" -match "*'o_func_reset_domain'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv" -match "*'o_func_late_domains'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv" -match "*'o_load_start'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv" -match "*'o_window_len'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv" -match "*'o_advance_count'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv" -match "*'o_session_cycles'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_core.sv" -match "*'o_compact'*"

// The camera outputs of the core (TAP access port, pin router configuration,
// session state) have no load in the central-compute build.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_cc.sv" -match "*'o_tap_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_cc.sv" -match "*'o_mode'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_cc.sv" -match "*'o_busy'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_cc.sv" -match "*'o_tester_sel'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_cc.sv" -match "*'o_start_wait'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_cc.sv" -match "*'o_pin_base'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/wjr_lbist_cc.sv" -match "*'o_deskew'*"
