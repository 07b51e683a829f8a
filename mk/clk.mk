# ============================================================================
# clk.mk : Clock controller unit test
# ============================================================================

CLK_BUILD := $(BUILD_DIR)/clk
CLK_SEED  ?= 7

# The C++ is built without optimization, because the build takes far longer
# than the run
CLK_VFLAGS := $(TB_CC_FLAGS) --assert --timescale 1ps/1ps \
              --x-assign unique --x-initial unique -O2 -j 2 -CFLAGS -O0 \
              -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-ZERODLY \
              -Wno-TIMESCALEMOD -Wno-INITIALDLY

CLK_RUN    := +verilator+rand+reset+2 +verilator+seed+$(CLK_SEED) +SEED=$(CLK_SEED)

CLK_COMMON := $(shell grep -hv '^\s*//' rtl/common.f | grep '\.sv')
CLK_RTL    := rtl/pkg/wjr_lbist_pkg.sv $(CLK_COMMON) $(shell grep -hv '^\s*//' rtl/clk.f | grep '\.sv')
CLK_TB     := dv/unit/clk/wjr_clk_ctrl_tb.sv

# The central-compute build (divider only) and the camera build (tester mux)
CLK_VARIANTS      := divider tester
CLK_PARAM_divider := -GTESTER=0
CLK_PARAM_tester  := -GTESTER=1

.PHONY: test-clk
TEST_TARGETS += test-clk

$(CLK_BUILD)/%/Vwjr_clk_ctrl_tb: $(CLK_RTL) $(CLK_TB) rtl/clk.f rtl/common.f mk/clk.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(CLK_VFLAGS) $(CLK_PARAM_$*) --top-module wjr_clk_ctrl_tb -Mdir $(@D)/obj \
	  -o ../Vwjr_clk_ctrl_tb $(CLK_RTL) $(CLK_TB) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }
	+@$(call tb_make,$(@D)/obj,Vwjr_clk_ctrl_tb,)

# Every variant must exit cleanly and print its PASS line
test-clk: $(foreach variant,$(CLK_VARIANTS),$(CLK_BUILD)/$(variant)/Vwjr_clk_ctrl_tb)
	@for variant in $(CLK_VARIANTS); do \
	  log=$(CLK_BUILD)/$$variant/test.log; \
	  $(CLK_BUILD)/$$variant/Vwjr_clk_ctrl_tb $(CLK_RUN) > $$log 2>&1; status=$$?; \
	  echo "$$variant:"; \
	  grep -E '^(PASS|FAIL|ERROR|Capture|Functional|Internal|Stopped|Tester|Scan|Abort|Core|First|Delivered|  )|%Error|%Warning' $$log | head -60; \
	  [ $$status -eq 0 ] && grep -q '^PASS wjr_clk_ctrl_tb:' $$log \
	    || { echo "FAIL wjr_clk_ctrl_tb ($$variant): no PASS line (exit $$status)"; exit 1; }; \
	done
