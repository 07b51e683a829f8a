# ============================================================================
# top.mk : Top-level testbench builds and tests
# ============================================================================

TOP_BUILD  := build/top
TOP_SEEDS  ?= 1 2 3 4
TOP_PYTHON ?= python3

# Warnings of the testbench code itself are not lint findings, the lint
# target checks the RTL.
TOP_VFLAGS := --binary --timing --assert --timescale 1ps/1ps \
              --x-assign unique --x-initial unique -O2 -j 4 \
              -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-ZERODLY \
              -Wno-TIMESCALEMOD -Wno-INITIALDLY

TOP_RUN    := +verilator+rand+reset+2 +verilator+error+limit+1000

TOP_TB_MODELS := dv/tb/wjr_tb_pkg.sv \
                 dv/tb/wjr_tb_clk_src.sv \
                 dv/tb/wjr_tb_dma_src.sv \
                 dv/tb/wjr_tb_dma_sink.sv \
                 dv/tb/wjr_tb_safety_mgr.sv \
                 dv/tb/wjr_tb_apb_master.sv \
                 dv/tb/wjr_tb_partition.sv \
                 dv/tb/wjr_tb_clk_mon.sv

TOP_MODEL   := dv/model/wjr_ref_pkg.sv dv/tb/wjr_tb_predict_pkg.sv
TOP_TESTS   := $(wildcard dv/tests/*.svh)
TOP_RTL_F   := rtl/wjr_lbist_cc.f
TOP_RTL_SRC := $(shell grep -hv '^\s*//' $(TOP_RTL_F) 2>/dev/null | grep '\.sv')

# Runs one test once per seed, each from its own random initial state. A run
# passes only with its PASS line and without any failed assertion.
define top_run
	@mkdir -p $(TOP_BUILD); failed=0; \
	for seed in $(TOP_SEEDS); do \
	  log=$(TOP_BUILD)/$(3)_seed$$seed.log; \
	  $(1) $(2) +verilator+seed+$$seed $(4) > $$log 2>&1; status=$$?; \
	  asserts=$$(grep -c -E '^\[[0-9]+\] %Error' $$log); \
	  if grep -q '^PASS $(3):' $$log && [ $$asserts -eq 0 ]; then \
	    grep '^PASS $(3):' $$log | sed "s/^PASS $(3):/PASS $(3) seed $$seed:/"; \
	  else failed=1; grep -E '^(PASS|FAIL|ERROR)' $$log | head -8; \
	    grep -m 3 -E '^\[[0-9]+\] %Error' $$log; \
	    echo "FAIL $(3) seed $$seed: $$asserts failed assertions (exit $$status), see $$log"; fi; \
	done; echo $$failed > $(TOP_BUILD)/$(3).status
endef

# Fails the target when any run of the test failed
define top_verdict
	@test "$$(cat $(TOP_BUILD)/$(1).status)" = 0 || { echo "FAIL $(1): see the runs above"; exit 1; }
endef

.PHONY: test-top-selftest test-top-stream test-top-lbist
TEST_TARGETS += test-top-selftest test-top-stream test-top-lbist

# ============================================================================
# Model self-test
# ============================================================================
$(TOP_BUILD)/selftest/Vwjr_tb_selftest: rtl/pkg/wjr_lbist_pkg.sv $(TOP_TB_MODELS) dv/tb/wjr_tb_selftest.sv
	@mkdir -p $(TOP_BUILD)/selftest
	verilator $(TOP_VFLAGS) --top-module wjr_tb_selftest -Mdir $(TOP_BUILD)/selftest \
	  -o Vwjr_tb_selftest rtl/pkg/wjr_lbist_pkg.sv $(TOP_TB_MODELS) dv/tb/wjr_tb_selftest.sv \
	  > $(TOP_BUILD)/selftest/build.log 2>&1 || { tail -40 $(TOP_BUILD)/selftest/build.log; exit 1; }

test-top-selftest: TOP_SEEDS := 1
test-top-selftest: $(TOP_BUILD)/selftest/Vwjr_tb_selftest
	$(call top_run,$<,$(TOP_RUN),wjr_tb_selftest,)
	$(call top_verdict,wjr_tb_selftest)

# ============================================================================
# Top-level testbench
# ============================================================================
$(TOP_BUILD)/tb/Vwjr_lbist_cc_tb: $(TOP_RTL_F) $(TOP_RTL_SRC) $(TOP_MODEL) $(TOP_TB_MODELS) \
                                  dv/tb/wjr_lbist_cc_tb.sv $(TOP_TESTS)
	@mkdir -p $(TOP_BUILD)/tb
	verilator $(TOP_VFLAGS) --top-module wjr_lbist_cc_tb -Mdir $(TOP_BUILD)/tb \
	  -o Vwjr_lbist_cc_tb -Idv/tests -Idv/model -f $(TOP_RTL_F) $(TOP_TB_MODELS) $(TOP_MODEL) \
	  dv/tb/wjr_lbist_cc_tb.sv > $(TOP_BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(TOP_BUILD)/tb/build.log; exit 1; }

test-top-stream: $(TOP_BUILD)/tb/Vwjr_lbist_cc_tb
	$(call top_run,$<,$(TOP_RUN) +TEST=stream_single,stream_single,)
	$(call top_verdict,stream_single)

test-top-lbist: $(TOP_BUILD)/tb/Vwjr_lbist_cc_tb
	@rm -f $(TOP_BUILD)/lbist_single_seed*_*.txt
	$(call top_run,$<,$(TOP_RUN) +TEST=lbist_single,lbist_single,+DUMP=$(TOP_BUILD)/lbist_single_seed$$seed)
	$(TOP_PYTHON) dv/py/misr_div.py $(TOP_BUILD)/lbist_single_seed*_good.txt \
	  $(TOP_BUILD)/lbist_single_seed*_defect.txt
	$(call top_verdict,lbist_single)
