# ============================================================================
# top.mk : Top-level testbench build and tests
# ============================================================================

TOP_BUILD  := $(BUILD_DIR)/top
TOP_SEEDS  ?= 1 2 3 4
TOP_PYTHON ?= python3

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

# The one simulation binary of the central-compute testbench. Every test of
# every area runs on it, chosen with +TEST and +SEED.
TOP_BIN := $(TOP_BUILD)/tb/Vwjr_lbist_cc_tb

.PHONY: test-top-lbist
TEST_TARGETS += test-top-selftest test-top-stream test-top-lbist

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
$(TOP_BIN): $(TOP_RTL_F) $(TOP_RTL_SRC) $(TOP_MODEL) $(TOP_TB_MODELS) dv/tb/wjr_lbist_cc_tb.sv \
            $(TOP_TESTS) mk/top.mk
	@mkdir -p $(TOP_BUILD)/tb
	$(VERILATOR) $(TOP_VFLAGS) --top-module wjr_lbist_cc_tb -Mdir $(TOP_BUILD)/tb \
	  -o Vwjr_lbist_cc_tb -Idv/tests -Idv/model -f $(TOP_RTL_F) $(TOP_TB_MODELS) $(TOP_MODEL) \
	  dv/tb/wjr_lbist_cc_tb.sv > $(TOP_BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/tb/build.log; exit 1; }

# ============================================================================
# Stream tests
# ============================================================================
$(eval $(call sim_test,test-top-stream,$(TOP_BIN),stream_single,$(TOP_SEEDS),))

# ============================================================================
# LBIST tests
# ============================================================================
# The signatures of every run are divided again in Python
$(eval $(call sim_test,test-top-lbist-runs,$(TOP_BIN),lbist_single,$(TOP_SEEDS),+DUMP=$(TOP_BUILD)/lbist_single))

test-top-lbist: test-top-lbist-runs
	$(TOP_PYTHON) dv/py/misr_div.py $(TOP_BUILD)/lbist_single_good.txt \
	  $(TOP_BUILD)/lbist_single_defect.txt
