# ============================================================================
# clk.mk : Clock controller unit test
# ============================================================================

CLK_BUILD := $(BUILD_DIR)/clk
CLK_SEED  ?= 7

# The C++ is built without optimization, because the build takes far longer
# than the run
CLK_VFLAGS := --binary --timing --assert --timescale 1ps/1ps \
              --x-assign unique --x-initial unique -O2 -j 4 -CFLAGS -O0 \
              -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-ZERODLY \
              -Wno-TIMESCALEMOD -Wno-INITIALDLY

CLK_RUN    := +verilator+rand+reset+2 +verilator+seed+$(CLK_SEED) +SEED=$(CLK_SEED)

CLK_COMMON := $(shell grep -hv '^\s*//' rtl/common.f | grep '\.sv')
CLK_RTL    := rtl/pkg/wjr_lbist_pkg.sv $(CLK_COMMON) $(shell grep -hv '^\s*//' rtl/clk.f | grep '\.sv')
CLK_TB     := dv/unit/clk/wjr_clk_ctrl_tb.sv

.PHONY: test-clk
TEST_TARGETS += test-clk

$(CLK_BUILD)/Vwjr_clk_ctrl_tb: $(CLK_RTL) $(CLK_TB) rtl/clk.f rtl/common.f
	@mkdir -p $(CLK_BUILD)
	$(VERILATOR) $(CLK_VFLAGS) --top-module wjr_clk_ctrl_tb -Mdir $(CLK_BUILD)/obj \
	  -o ../Vwjr_clk_ctrl_tb $(CLK_RTL) $(CLK_TB) > $(CLK_BUILD)/build.log 2>&1 \
	  || { tail -40 $(CLK_BUILD)/build.log; exit 1; }

# The run fails unless the PASS line appears
test-clk: $(CLK_BUILD)/Vwjr_clk_ctrl_tb
	$< $(CLK_RUN) > $(CLK_BUILD)/test.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|Capture|Functional|Internal|  )|%Error|%Warning' $(CLK_BUILD)/test.log | head -60; \
	  grep -q '^PASS wjr_clk_ctrl_tb:' $(CLK_BUILD)/test.log || { echo "FAIL wjr_clk_ctrl_tb: no PASS line (exit $$status)"; exit 1; }
