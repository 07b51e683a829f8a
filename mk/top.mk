# ============================================================================
# top.mk : Top-level testbench build and tests
# ============================================================================

TOP_BUILD  := $(BUILD_DIR)/top
TOP_SEEDS  ?= 1 2 3 4

# Warnings of the testbench code itself are not lint findings, the lint
# target checks the RTL.
TOP_VFLAGS := --binary --timing --assert --timescale 1ps/1ps \
              --x-assign unique --x-initial unique -O2 -j 2 \
              -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-ZERODLY \
              -Wno-TIMESCALEMOD -Wno-INITIALDLY

TOP_TB_MODELS := dv/tb/wjr_tb_pkg.sv \
                 dv/tb/wjr_tb_clk_src.sv \
                 dv/tb/wjr_tb_dma_src.sv \
                 dv/tb/wjr_tb_dma_sink.sv \
                 dv/tb/wjr_tb_safety_mgr.sv \
                 dv/tb/wjr_tb_apb_master.sv \
                 dv/tb/wjr_tb_partition.sv \
                 dv/tb/wjr_tb_clk_mon.sv \
                 dv/tb/wjr_tb_x_mon.sv

TOP_MODEL   := dv/model/wjr_ref_pkg.sv dv/tb/wjr_tb_predict_pkg.sv
TOP_TESTS   := $(wildcard dv/tests/*.svh)
TOP_RTL_F   := rtl/wjr_lbist_cc.f
TOP_RTL_SRC := $(shell grep -hv '^\s*//' $(TOP_RTL_F) 2>/dev/null | grep '\.sv')

# The fixture core sits behind partition 0 of the testbench. Its list repeats
# the shared package, so only the files that the build lacks are added.
TOP_FIXTURE_F   := rtl/wjr_fixture_core.f
TOP_FIXTURE_SRC := $(filter-out $(TOP_RTL_SRC),$(shell grep -hv '^\s*//' $(TOP_FIXTURE_F) 2>/dev/null | grep '\.sv'))

# The one simulation binary of the central-compute testbench. Every test of
# every area runs on it, chosen with +TEST and +SEED.
TOP_BIN := $(TOP_BUILD)/tb/Vwjr_lbist_cc_tb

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

$(eval $(call sim_test,test-top-selftest,$(TOP_SELFTEST_BIN),wjr_tb_selftest,1,))

# ============================================================================
# Top-level testbench
# ============================================================================
$(TOP_BIN): $(TOP_RTL_F) $(TOP_RTL_SRC) $(TOP_FIXTURE_F) $(TOP_FIXTURE_SRC) $(TOP_MODEL) \
            $(TOP_TB_MODELS) dv/tb/wjr_lbist_cc_tb.sv $(TOP_TESTS)
	@mkdir -p $(TOP_BUILD)/tb
	$(VERILATOR) $(TOP_VFLAGS) --top-module wjr_lbist_cc_tb -Mdir $(TOP_BUILD)/tb \
	  -o Vwjr_lbist_cc_tb -Idv/tests -Idv/model -f $(TOP_RTL_F) $(TOP_FIXTURE_SRC) \
	  $(TOP_TB_MODELS) $(TOP_MODEL) dv/tb/wjr_lbist_cc_tb.sv > $(TOP_BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/tb/build.log; exit 1; }

# ============================================================================
# Stream tests
# ============================================================================
TOP_STREAM_SEEDS ?= 1 2

$(eval $(call sim_test,test-top-stream,$(TOP_BIN),stream_single,$(TOP_SEEDS),))

# Eight partitions, then the same set at 4 and 2 channels and at 120 and
# 60 MHz shift
$(eval $(call sim_test,test-top-stream-eight,$(TOP_BIN),stream_eight,$(TOP_SEEDS),))
$(eval $(call sim_test,test-top-stream-eight-c4,$(TOP_BIN),stream_eight,$(TOP_STREAM_SEEDS),+CHANNELS=4))
$(eval $(call sim_test,test-top-stream-eight-c2,$(TOP_BIN),stream_eight,$(TOP_STREAM_SEEDS),+CHANNELS=2))
$(eval $(call sim_test,test-top-stream-eight-s120,$(TOP_BIN),stream_eight,$(TOP_STREAM_SEEDS),+SHIFT_DIV=1))
$(eval $(call sim_test,test-top-stream-eight-s60,$(TOP_BIN),stream_eight,$(TOP_STREAM_SEEDS),+SHIFT_DIV=2))

# Directed stream tests, each on its own seeds
TOP_STREAM_TESTS := reorder mask_queue dry_last egress_full empty_start drain_end xmask \
                    abort_shift abort_pulse abort_discard reset_core reset_func func_clock_stop
$(foreach test,$(TOP_STREAM_TESTS),$(eval $(call sim_test,test-top-stream-$(subst _,-,$(test)),$(TOP_BIN),stream_$(test),$(TOP_STREAM_SEEDS),)))

# One target per protocol error code
TOP_PROTO_CODES := 1 2 3 4 5 6 7
$(foreach code,$(TOP_PROTO_CODES),$(eval $(call sim_test,test-top-stream-proto$(code),$(TOP_BIN),stream_proto,$(TOP_STREAM_SEEDS),+CODE=$(code))))

TOP_STREAM_TARGETS := test-top-stream test-top-stream-eight test-top-stream-eight-c4 \
                      test-top-stream-eight-c2 test-top-stream-eight-s120 \
                      test-top-stream-eight-s60 \
                      $(foreach test,$(TOP_STREAM_TESTS),test-top-stream-$(subst _,-,$(test))) \
                      $(foreach code,$(TOP_PROTO_CODES),test-top-stream-proto$(code))

TEST_TARGETS += $(TOP_STREAM_TARGETS)

# All stream targets side by side
.PHONY: test-top-stream-all
test-top-stream-all: $(TOP_STREAM_TARGETS)
