// ============================================================================
// lint_waivers.vlt : Testbench lint waivers, each with its reason
// ============================================================================

`verilator_config

// ============================================================================
// Whole testbench
// ============================================================================
// The RTL is linted in its own builds with the RTL waivers, so here only the
// testbench code is checked.
lint_off -file "*rtl/*"

// Models, monitors and tests keep their own state in variables that only
// their own process writes, updated with blocking assignments in clocked
// processes so that later lines of the same process read the new value.
lint_off -rule BLKSEQ -file "*dv/*"

// Testbench variables start from their declared value at time zero, and
// tasks change them later. Nothing relies on the value being set again.
lint_off -rule PROCASSINIT -file "*dv/*"

// A package holds several classes, and a test file may hold a helper class
// of its own, so the names of files and classes differ.
lint_off -rule DECLFILENAME -file "*dv/*"

// Delays are computed from clock periods and settle times, which the models
// and tests never set to zero.
lint_off -rule ZERODLY -file "*dv/*"

// Loop indices, partition and domain numbers and register words are int or
// full words, and a use that needs only some of their bits is normal.
lint_off -rule UNUSEDSIGNAL -file "*dv/*" -match "*Bits of *"

// Register reads, stream waits and access tasks return status, data and
// counts through output arguments, and a caller that checks only some of
// them leaves the others unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/*" -match "*Function variable is not used*"

// ============================================================================
// Classes and procedural test code
// ============================================================================
// Packages, tests and the reference model hold no nets or instances. Their
// arithmetic mixes int counters, longint times and narrower register fields,
// and the zero or sign extension of the narrower operand is intended. Width
// warnings stay on in the testbench modules, where ports are connected.
lint_off -rule WIDTHEXPAND -file "*dv/tests/*"
lint_off -rule WIDTHEXPAND -file "*dv/model/*"
lint_off -rule WIDTHEXPAND -file "*dv/tb/*_pkg.sv"

// Register offsets, result codes and other constants of the packages are
// shared by both top-level testbenches, and each uses a subset.
lint_off -rule UNUSEDPARAM -file "*dv/tb/*_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/model/*_pkg.sv"

// Class constructors and methods name their arguments after the members
// they set (this.name = name), which hides the member by design.
lint_off -rule VARHIDDEN -file "*dv/tb/*_pkg.sv"
lint_off -rule VARHIDDEN -file "*dv/model/*_pkg.sv"

// The capture classes of the LBIST and camera session tests take their
// capture program in the constructor under the member's own name.
lint_off -rule VARHIDDEN -file "*dv/tests/wjr_tests_lbist.svh" -match "*'capture_program'*"
lint_off -rule VARHIDDEN -file "*dv/tests/wjr_test_cam_session.svh" -match "*'capture_program'*"

// Class members are written and read by the tests through class handles,
// which the linter does not count as drivers or loads. The stream set's
// capture program, for example, is filled by every stream test before
// predict() reads it.
lint_off -rule UNDRIVEN -file "*dv/tb/*_pkg.sv" -match "*Signal is not driven: *"
lint_off -rule UNDRIVEN -file "*dv/model/*_pkg.sv" -match "*Signal is not driven: *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*_pkg.sv" -match "*Signal is not used: *"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/*_pkg.sv" -match "*Signal is not used: *"

// The outputs of a pure virtual method are driven by its overrides, which
// the linter does not see as drivers of the prototype.
lint_off -rule UNDRIVEN -file "*dv/model/wjr_ref_pkg.sv" -match "*Function variable is not driven: 'value'*"
lint_off -rule UNDRIVEN -file "*dv/model/wjr_ref_pkg.sv" -match "*Function variable is not driven: 'unknown'*"

// ============================================================================
// Cover modules
// ============================================================================
// Each covergroup's sample() arguments carry the names of the signals that
// they sample, and the simulator declares option, type_option and an
// internal counter in every covergroup.
lint_off -rule VARHIDDEN -file "*dv/coverage/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/*" -match "*Signal is not driven, nor used: 'option'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/*" -match "*Signal is not driven, nor used: 'type_option'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/*" -match "*Signal is not driven, nor used: '__V*"

// Session state of the cover package that only the camera cover modules
// read, so the central-compute build leaves it unread
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/wjr_cov_pkg.sv" -match "*'session_window_min'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/coverage/wjr_cov_pkg.sv" -match "*'capture_pending'*"

// ============================================================================
// Testbench modules
// ============================================================================
// The partition model's scan-out flops are one array element per domain,
// each written on its own domain clock, and all of them again by refresh(),
// which a test calls after it changes the cell state directly.
lint_off -rule MULTIDRIVEN -file "*dv/tb/wjr_tb_partition.sv" -match "*domain_out'*"
lint_off -rule MULTIDRIVEN -file "*dv/tb/wjr_tb_partition.sv" -match "*domain_unknown'*"

// The stuck-cell writer of the central-compute testbench overwrites one
// fixture cell after every edge of its domain clock, which makes a second
// driver of the bank's cells by design.
lint_off -rule MULTIDRIVEN -file "*rtl/fixture/wjr_fixture_scan_bank.sv" -match "*cells_r'*"

// The fixture core sits behind partition 0 for its scan chains only. Its
// request and result ports are exercised by the fixture unit testbench.
lint_off -rule PINCONNECTEMPTY -file "*dv/tb/wjr_lbist_cc_tb.sv" -match "*'o_re*"

// The clock source serves both top-level testbenches. The central-compute
// build has no tester clock and no TAP, so those two clocks have no load.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_lbist_cc_tb.sv" -match "*'tester_clk'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_lbist_cc_tb.sv" -match "*'tck'*"

// The weight register constants are shared by both testbenches, and the
// camera tests use a subset.
lint_off -rule UNUSEDPARAM -file "*dv/tests/wjr_test_weight_regs_lib.svh"

// Monitor and clock-source records that the tests read through the instance
// path (u_mon.idle_time, u_clk.func_last_rise), which the linter does not
// count as loads
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_clk_mon.sv" -match "*'idle_time'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_clk_src.sv" -match "*'func_last_rise'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_clk_src.sv" -match "*'func_last_fall'*"

// The model self-test drives the partition clocks itself and runs its APB
// master against a small full-word slave without protection, so the other
// clocks, the strobes, pprot and the partition's unknown flags have no load.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_selftest.sv" -match "*'func_clk'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_selftest.sv" -match "*'tester_clk'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_selftest.sv" -match "*'tck'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_selftest.sv" -match "*'pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/wjr_tb_selftest.sv" -match "*'pprot'*"
lint_off -rule PINMISSING -file "*dv/tb/wjr_tb_selftest.sv" -match "*'o_scan_out_unknown'*"

// ============================================================================
// Unit testbenches
// ============================================================================
// The decompressor and MISR tests observe only the slice outputs of their
// own unit, and the signature test leaves the collector's compare outputs to
// the fail-collector test.
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/decomp/wjr_decomp_tb.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/misr/wjr_misr_tb.sv"
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/sig/wjr_sig_tb.sv" -match "*'o_cmp_*"

// The control test feeds session control from a stand-in for the collector's
// compare status, and the collector's own compare outputs are checked by the
// fail-collector test.
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/ctrl/wjr_ctrl_tb.sv" -match "*'o_cmp_*"

// Variables passed by reference, which the linter does not count as loads
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/seq/wjr_seq_tb.sv" -match "*'table_ptr'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/clk/wjr_clk_ctrl_tb.sv" -match "*'take_late_t'*"

// The second OCC of the clock test is checked on its partition clocks only,
// because it exists to skew the take code at its synchronizer.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/clk/wjr_clk_ctrl_tb.sv" -match "*'skew_*"

// The capture class of the model self-test: the test sets the defect
// members through the class handle, and the constructor names its argument
// after the member it sets.
lint_off -rule UNDRIVEN -file "*dv/model/wjr_ref_selftest.sv" -match "*'defect_*"
lint_off -rule VARHIDDEN -file "*dv/model/wjr_ref_selftest.sv" -match "*'chains'*"

// The fail-collector test presets the compare counts near saturation with a
// force, because the limit cannot be reached by simulated mismatches.
lint_off -rule MULTIDRIVEN -file "*rtl/ctrl/wjr_fail_collect.sv" -match "*'cmp_status_r'*"
