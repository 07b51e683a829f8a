# ============================================================================
# top.mk : Top-level testbench build and tests
# ============================================================================

TOP_BUILD  := $(BUILD_DIR)/top
TOP_SEEDS  ?= 1 2 3 4

# Warnings of the testbench code itself are not lint findings, the lint
# target checks the RTL. Verilator writes the model in pieces, and tb_make
# compiles them in the job slots of make -j.
TOP_VFLAGS := --cc --exe --main --timing --assert --timescale 1ps/1ps \
              --x-assign unique --x-initial unique -O2 -j 2 $(TB_SPLIT_FLAGS) \
              -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-ZERODLY \
              -Wno-TIMESCALEMOD -Wno-INITIALDLY

# Variables of the generated Makefile, for example its optimization levels,
# and sources read after the testbench, for example bound cover modules
TOP_MAKE_ARGS :=
TOP_EXTRA_SRC :=

TOP_TB_MODELS := dv/tb/wjr_tb_pkg.sv \
                 dv/tb/wjr_tb_clk_src.sv \
                 dv/tb/wjr_tb_dma_src.sv \
                 dv/tb/wjr_tb_dma_sink.sv \
                 dv/tb/wjr_tb_safety_mgr.sv \
                 dv/tb/wjr_tb_apb_master.sv \
                 dv/tb/wjr_tb_partition.sv \
                 dv/tb/wjr_tb_clk_mon.sv \
                 dv/tb/wjr_tb_x_mon.sv \
                 dv/tb/wjr_tb_irq_mon.sv

TOP_MODEL   := dv/model/wjr_ref_pkg.sv dv/tb/wjr_tb_predict_pkg.sv
TOP_TESTS   := $(filter-out dv/tests/wjr_test_cam_% dv/tests/wjr_tests_cam.svh,$(wildcard dv/tests/*.svh))
TOP_RTL_F   := rtl/wjr_lbist_cc.f
TOP_RTL_SRC := $(shell grep -hv '^\s*//' $(TOP_RTL_F) 2>/dev/null | grep '\.sv')

# The fixture core sits behind partition 0 of the testbench. Its list repeats
# the shared package, so only the files that the build lacks are added.
TOP_FIXTURE_F   := rtl/wjr_fixture_core.f
TOP_FIXTURE_SRC := $(filter-out $(TOP_RTL_SRC),$(shell grep -hv '^\s*//' $(TOP_FIXTURE_F) 2>/dev/null | grep '\.sv'))

# The one simulation binary of the central-compute testbench. Every test of
# every area runs on it, chosen with +TEST and +SEED, and every run writes
# the coverage data that make coverage merges.
TOP_BIN := $(TOP_BUILD)/tb/Vwjr_lbist_cc_tb

TEST_BUILDS   += $(TOP_BIN)
COVERAGE_BINS += $(TOP_BIN)

TEST_TARGETS += test-top-selftest

# ============================================================================
# Model self-test
# ============================================================================
TOP_SELFTEST_BIN := $(TOP_BUILD)/selftest/Vwjr_tb_selftest

$(TOP_SELFTEST_BIN): rtl/pkg/wjr_lbist_pkg.sv $(TOP_TB_MODELS) dv/tb/wjr_tb_selftest.sv
	@mkdir -p $(TOP_BUILD)/selftest
	$(VERILATOR) $(TOP_VFLAGS) --top-module wjr_tb_selftest -Mdir $(TOP_BUILD)/selftest \
	  -o Vwjr_tb_selftest rtl/pkg/wjr_lbist_pkg.sv $(TOP_TB_MODELS) dv/tb/wjr_tb_selftest.sv \
	  > $(TOP_BUILD)/selftest/build.log 2>&1 || { tail -40 $(TOP_BUILD)/selftest/build.log; exit 1; }
	+@$(call tb_make,$(TOP_BUILD)/selftest,Vwjr_tb_selftest,$(TOP_MAKE_ARGS))

$(eval $(call sim_test,test-top-selftest,$(TOP_SELFTEST_BIN),wjr_tb_selftest,1,))

# ============================================================================
# Top-level testbench
# ============================================================================
$(TOP_BIN): $(TOP_RTL_F) $(TOP_RTL_SRC) $(TOP_FIXTURE_F) $(TOP_FIXTURE_SRC) $(TOP_MODEL) \
            $(TOP_TB_MODELS) dv/tb/wjr_lbist_cc_tb.sv $(TOP_TESTS) $(COVERAGE_DEPS)
	@mkdir -p $(TOP_BUILD)/tb
	$(VERILATOR) $(TOP_VFLAGS) $(COVERAGE_VFLAGS) --top-module wjr_lbist_cc_tb -Mdir $(TOP_BUILD)/tb \
	  -o Vwjr_lbist_cc_tb -Idv/tests -Idv/model -f $(TOP_RTL_F) $(TOP_FIXTURE_SRC) \
	  $(TOP_TB_MODELS) $(TOP_MODEL) dv/tb/wjr_lbist_cc_tb.sv $(TOP_EXTRA_SRC) $(COVERAGE_CC_SRC) \
	  > $(TOP_BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/tb/build.log; exit 1; }
	+@$(call tb_make,$(TOP_BUILD)/tb,Vwjr_lbist_cc_tb,$(COVERAGE_MAKE_ARGS) $(TOP_MAKE_ARGS))

# $(call top_test,TARGET,TEST,SEEDS[,PLUSARGS]) runs TEST of the testbench
# on every seed, in make test and in make coverage
define top_test
$(eval $(call sim_test,$(1),$(TOP_BIN),$(2),$(3),$(4)))
TEST_TARGETS += $(1)
endef

# ============================================================================
# Stream tests
# ============================================================================
TOP_STREAM_SEEDS ?= 1 2

$(eval $(call top_test,test-top-stream,stream_single,$(TOP_SEEDS)))

# Eight partitions, then the same set at 4 and 2 channels and at 120 and
# 60 MHz shift
$(eval $(call top_test,test-top-stream-eight,stream_eight,$(TOP_SEEDS)))
$(eval $(call top_test,test-top-stream-eight-c4,stream_eight,$(TOP_STREAM_SEEDS),+CHANNELS=4))
$(eval $(call top_test,test-top-stream-eight-c2,stream_eight,$(TOP_STREAM_SEEDS),+CHANNELS=2))
$(eval $(call top_test,test-top-stream-eight-s120,stream_eight,$(TOP_STREAM_SEEDS),+SHIFT_DIV=1))
$(eval $(call top_test,test-top-stream-eight-s60,stream_eight,$(TOP_STREAM_SEEDS),+SHIFT_DIV=2))

# Four partitions at 2 and 4 channels, one session at each shift ratio
$(eval $(call top_test,test-top-stream-modes-c2,stream_modes,1,+CHANNELS=2 +SHIFT_DIVS=012))
$(eval $(call top_test,test-top-stream-modes-c4,stream_modes,2,+CHANNELS=4 +SHIFT_DIVS=012))

# Directed stream tests, each on its own seeds
TOP_STREAM_TESTS := reorder mask_queue dry_last egress_full empty_start drain_end xmask \
                    abort_shift abort_pulse abort_discard reset_core reset_func func_clock_stop
$(foreach test,$(TOP_STREAM_TESTS),$(eval $(call top_test,test-top-stream-$(subst _,-,$(test)),stream_$(test),$(TOP_STREAM_SEEDS))))

# Egress full at the last advance of a load, one seed
$(eval $(call top_test,test-top-stream-egress-last,stream_egress_last,1))

# Egress full stepped one beat at a time onto the last advance, one seed
$(eval $(call top_test,test-top-stream-egress-step,stream_egress_step,1))

# Abort on beats 0 to 4 of an offered response packet with the sink ready
# in about 10% of cycles, and the ingress stall counted by beat position
$(eval $(call top_test,test-top-stream-abort-egress,stream_abort_egress,$(TOP_STREAM_SEEDS)))
$(eval $(call top_test,test-top-stream-ingress-stall,stream_ingress_stall,$(TOP_STREAM_SEEDS)))

# Abort swept over the core edges around the last advance of a response,
# with the sink ready in about 10% of cycles
$(eval $(call top_test,test-top-stream-abort-last,stream_abort_last,$(TOP_STREAM_SEEDS)))

# Protocol errors and the run watchdog swept over the phases of a session,
# one seed each
$(eval $(call top_test,test-top-stream-proto-phases,stream_proto_phases,1))
$(eval $(call top_test,test-top-stream-timeout-phases,stream_timeout_phases,1))

# One target per protocol error code
TOP_PROTO_CODES := 1 2 3 4 5 6 7
$(foreach code,$(TOP_PROTO_CODES),$(eval $(call top_test,test-top-stream-proto$(code),stream_proto,$(TOP_STREAM_SEEDS),+CODE=$(code))))

# All stream targets side by side
TOP_STREAM_TARGETS := $(filter test-top-stream%,$(TEST_TARGETS))

.PHONY: test-top-stream-all
test-top-stream-all: $(TOP_STREAM_TARGETS)

# ============================================================================
# Register tests
# ============================================================================
TOP_REG_SEEDS ?= 1 2

$(eval $(call top_test,test-top-weight-regs,weight_regs,$(TOP_REG_SEEDS)))

# Error and event bits raised and cleared with their enables set and clear
$(eval $(call top_test,test-top-irq-regs,irq_regs,$(TOP_REG_SEEDS)))

# o_irq one core cycle after the access edge of every write that moves it
$(eval $(call top_test,test-top-irq-latency,irq_latency,$(TOP_REG_SEEDS)))

# ============================================================================
# Compare errors, resets, sequences and registers
# ============================================================================
TOP_COMPARE_ERROR_SEEDS ?= 1 2

# One target per protocol error case of a compare session, and code 8 of a
# stream session
TOP_COMPARE_PROTO_CASES := beats_first beats_pattern beats_unload unload_stream unload_missing \
                           unload_repeat unload_early order_ahead order_unload
$(foreach case,$(TOP_COMPARE_PROTO_CASES),$(eval $(call top_test,test-top-compare-proto-$(subst _,-,$(case)),compare_proto,$(TOP_COMPARE_ERROR_SEEDS),+CASE=$(case))))

# Codes 4, 8, 9 and 10, each offered in the hand-over, a load and a window
TOP_COMPARE_PHASE_CODES := 4 8 9 10
$(foreach code,$(TOP_COMPARE_PHASE_CODES),$(eval $(call top_test,test-top-compare-proto-phases$(code),compare_proto_phases,1,+CODE=$(code))))

# The packet order of a stream session in a compare session, then the
# strict order
$(eval $(call top_test,test-top-compare-order,compare_order,$(TOP_COMPARE_ERROR_SEEDS)))

# Directed tests, each on its own seeds
TOP_COMPARE_ERROR_TESTS := abort_shift abort_capture reset_core seq_modes stall overflow regs
$(foreach test,$(TOP_COMPARE_ERROR_TESTS),$(eval $(call top_test,test-top-compare-$(subst _,-,$(test)),compare_$(test),$(TOP_COMPARE_ERROR_SEEDS))))

TOP_COMPARE_ERROR_TARGETS := test-top-compare-order \
                             $(foreach code,$(TOP_COMPARE_PHASE_CODES),test-top-compare-proto-phases$(code)) \
                             $(foreach case,$(TOP_COMPARE_PROTO_CASES),test-top-compare-proto-$(subst _,-,$(case))) \
                             $(foreach test,$(TOP_COMPARE_ERROR_TESTS),test-top-compare-$(subst _,-,$(test)))

.PHONY: test-top-compare-errors
test-top-compare-errors: $(TOP_COMPARE_ERROR_TARGETS)


# ============================================================================
# Compare tests
# ============================================================================
TOP_COMPARE_SEEDS ?= 1 2

# A good device at 8, 4 and 2 channels. The 4-channel run holds the unload
# packets until window N-1 has been open for 400 core cycles.
$(eval $(call top_test,test-top-compare-c8,compare_session,$(TOP_COMPARE_SEEDS),+CHANNELS=8))
$(eval $(call top_test,test-top-compare-c4,compare_session,$(TOP_COMPARE_SEEDS),+CHANNELS=4 +LATE_UNLOAD))
$(eval $(call top_test,test-top-compare-c2,compare_session,$(TOP_COMPARE_SEEDS),+CHANNELS=2))

# Stuck-at defects, and a defect in the last step of the final pass
$(eval $(call top_test,test-top-compare-defect,compare_defect,$(TOP_COMPARE_SEEDS)))
$(eval $(call top_test,test-top-compare-last,compare_last,$(TOP_COMPARE_SEEDS)))

# Shift efficiency at 4 channels and 240 MHz (asserted), 8 channels and
# 240 MHz (reported) and 8 channels and 120 MHz (no stall asserted)
$(eval $(call top_test,test-top-compare-eff,compare_eff,1,+CHANNELS=4))
$(eval $(call top_test,test-top-compare-eff-c8,compare_eff,1,+CHANNELS=8))
$(eval $(call top_test,test-top-compare-eff-s120,compare_eff,1,+CHANNELS=8 +SHIFT_DIV=1))

# All compare targets side by side
TOP_COMPARE_TARGETS := $(filter test-top-compare%,$(TEST_TARGETS))

.PHONY: test-top-compare-all
test-top-compare-all: $(TOP_COMPARE_TARGETS)
