# ============================================================================
# formal.mk : Abort bound and gate exclusion proofs, assertion runs
# ============================================================================

FORMAL_BUILD       := $(BUILD_DIR)/formal
FORMAL_ABORT_TASKS ?= timing bound cover
FORMAL_ABORT_SEEDS ?= 1 2 3 4
FORMAL_ABORT_RESET_SEEDS ?= 5 6 7 8

ABORT_RTL := rtl/pkg/wjr_lbist_pkg.sv \
             $(shell grep -hv '^\s*//' rtl/common.f | grep '\.sv') \
             $(shell grep -hv '^\s*//' rtl/clk.f | grep '\.sv')
FORMAL_CLOCKS   := formal/wjr_formal_clk_pkg.sv formal/wjr_formal_clk_src.sv
FORMAL_INCLUDES := formal/wjr_step_clk.svh

ABORT_TB  := $(FORMAL_CLOCKS) formal/abort/wjr_abort_check.sv formal/abort/wjr_abort_formal.sv \
             formal/abort/wjr_abort_tb.sv

# The checker's observation flops start from their declared values, as in the
# proof (PROCASSINIT), and the functional phases are random delays (ZERODLY)
ABORT_VFLAGS := --binary --timing --assert --timescale 1ps/1ps -DWJR_NUM_PARTITIONS=2 -Iformal \
                --x-assign unique --x-initial unique -O2 -j 2 -CFLAGS -O1 \
                -Wno-fatal -Wno-lint -Wno-style -Wno-PROCASSINIT -Wno-ZERODLY

.PHONY: formal-abort formal-abort-proof formal-abort-deep formal-abort-sva formal-abort-sva-reset
FORMAL_TARGETS += formal-abort
TEST_TARGETS   += formal-abort-sva-reset

formal-abort: formal-abort-proof formal-abort-sva

# ============================================================================
# Proof
# ============================================================================
formal-abort-proof:
	@mkdir -p $(FORMAL_BUILD)
	cd formal/abort && TMPDIR=/tmp $(SBY) -f -j 2 --prefix ../../$(FORMAL_BUILD)/abort \
	  abort.sby $(FORMAL_ABORT_TASKS)
	@echo "PASS formal-abort-proof: $(FORMAL_ABORT_TASKS)"

# Cover of an abort during a capture pulse, outside make formal for its run
# time
formal-abort-deep:
	@mkdir -p $(FORMAL_BUILD)
	cd formal/abort && TMPDIR=/tmp $(SBY) -f -j 1 --prefix ../../$(FORMAL_BUILD)/abort \
	  abort.sby cover_capture
	@echo "PASS formal-abort-deep: cover_capture"

# ============================================================================
# Concurrent assertions in Verilator
# ============================================================================
$(FORMAL_BUILD)/abort_sva/sim: $(ABORT_RTL) $(ABORT_TB) $(FORMAL_INCLUDES) rtl/common.f rtl/clk.f \
                              mk/formal.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(ABORT_VFLAGS) --top-module wjr_abort_tb -Mdir $(@D)/obj -o ../sim \
	  $(ABORT_RTL) $(ABORT_TB) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# $(call sva_runs,TARGET,SEEDS,PLUSARGS,NAME)
# Runs the binary once per seed. A run passes only with its PASS line, no
# failed assertion and a clean exit.
define sva_runs
	@failed=""; for seed in $(2); do \
	  log=$(dir $<)$(1)_seed$$seed.log; \
	  $< +verilator+seed+$$seed +verilator+rand+reset+2 $(3) > $$log 2>&1; code=$$?; \
	  if grep -q '^PASS $(4):' $$log && ! grep -q '%Error' $$log && [ $$code -eq 0 ]; then \
	    grep '^PASS $(4):' $$log | sed "s/^PASS $(4):/PASS $(4) seed $$seed:/"; \
	  else \
	    grep -m 3 -E '^FAIL|%Error' $$log; failed="$$failed $$seed"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL $(1): seeds$$failed"; exit 1; fi; \
	echo "PASS $(1): seeds $(2)"
endef

formal-abort-sva: $(FORMAL_BUILD)/abort_sva/sim
	$(call sva_runs,formal-abort-sva,$(FORMAL_ABORT_SEEDS),,abort_sva)

# Functional resets inside sessions as well
formal-abort-sva-reset: $(FORMAL_BUILD)/abort_sva/sim
	$(call sva_runs,formal-abort-sva-reset,$(FORMAL_ABORT_RESET_SEEDS),+FUNC_RESET_ANYTIME,abort_sva)

# ============================================================================
# Gate exclusion after a retake
# ============================================================================
FORMAL_RETAKE_SEEDS ?= 1 2 3 4

RETAKE_TB := $(FORMAL_CLOCKS) formal/retake/wjr_retake_check.sv formal/retake/wjr_retake_formal.sv \
             formal/retake/wjr_retake_tb.sv

.PHONY: formal-retake formal-retake-sva
FORMAL_TARGETS += formal-retake
TEST_TARGETS   += formal-retake-sva

formal-retake:
	@mkdir -p $(FORMAL_BUILD)
	cd formal/retake && TMPDIR=/tmp $(SBY) -f -j 2 --prefix ../../$(FORMAL_BUILD)/retake \
	  retake.sby retake cover cover_deep
	@echo "PASS formal-retake: retake cover cover_deep"

$(FORMAL_BUILD)/retake_sva/sim: $(ABORT_RTL) $(RETAKE_TB) $(FORMAL_INCLUDES) rtl/common.f rtl/clk.f \
                               mk/formal.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(ABORT_VFLAGS) --top-module wjr_retake_tb -Mdir $(@D)/obj -o ../sim \
	  $(ABORT_RTL) $(RETAKE_TB) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

formal-retake-sva: $(FORMAL_BUILD)/retake_sva/sim
	$(call sva_runs,formal-retake-sva,$(FORMAL_RETAKE_SEEDS),,retake_sva)

# ============================================================================
# Expected-bit order of a compare session
# ============================================================================
FORMAL_COMPARE_SEEDS ?= 1 2 3 4

COMPARE_RTL := rtl/pkg/wjr_lbist_pkg.sv rtl/stream/wjr_stream_pkg.sv rtl/seq/wjr_seq_pkg.sv \
               rtl/common/wjr_assert_off.sv rtl/stream/wjr_stream_unpack.sv rtl/seq/wjr_seq_part.sv
COMPARE_TB  := formal/compare/wjr_compare_check.sv formal/compare/wjr_compare_tb.sv

COMPARE_VFLAGS := --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
                  -O2 -j 2 -CFLAGS -O1 -Wno-fatal -Wno-lint -Wno-style

.PHONY: formal-compare formal-compare-sva
FORMAL_TARGETS += formal-compare
TEST_TARGETS   += formal-compare-sva

formal-compare:
	@mkdir -p $(FORMAL_BUILD)
	cd formal/compare && TMPDIR=/tmp $(SBY) -f -j 2 --prefix ../../$(FORMAL_BUILD)/compare \
	  compare.sby order cover
	@echo "PASS formal-compare: order cover"

$(FORMAL_BUILD)/compare_sva/sim: $(COMPARE_RTL) $(COMPARE_TB) mk/formal.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(COMPARE_VFLAGS) --top-module wjr_compare_tb -Mdir $(@D)/obj -o ../sim \
	  $(COMPARE_RTL) $(COMPARE_TB) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

formal-compare-sva: $(FORMAL_BUILD)/compare_sva/sim
	$(call sva_runs,formal-compare-sva,$(FORMAL_COMPARE_SEEDS),,compare_sva)
