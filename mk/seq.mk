# ============================================================================
# seq.mk : Pattern sequencer lint and unit test
# ============================================================================

SEQ_BUILD := $(BUILD_DIR)/seq
SEQ_TB    := $(SEQ_BUILD)/obj/Vwjr_seq_tb
SEQ_SEEDS := 1 2 3
SEQ_RTL   := rtl/pkg/wjr_lbist_pkg.sv \
             rtl/pkg/wjr_lbist_regs_pkg.sv \
             rtl/common/wjr_assert_off.sv \
             rtl/common/wjr_sync_bit.sv \
             rtl/common/wjr_sync_toggle.sv \
             $(shell grep -hv '^\s*//' rtl/seq.f | grep '\.sv')

SEQ_VFLAGS := $(TB_CC_FLAGS) --assert --timescale 1ps/1ps -j 2 \
              --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style

.PHONY: test-seq test-seq-lint test-seq-sim
TEST_TARGETS += test-seq

test-seq: test-seq-lint test-seq-sim

# The package's parameters serve every unit, so those unused here are waived
test-seq-lint: $(SEQ_RTL) rtl/seq.f
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module wjr_seq $(SEQ_RTL)
	$(SLANG) --top wjr_seq $(SEQ_RTL)

# Each seed randomizes the initial state of every register
test-seq-sim: $(SEQ_TB)
	@for seed in $(SEQ_SEEDS); do \
	  log=$(SEQ_BUILD)/sim_$$seed.log; \
	  $(SEQ_TB) +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $$log; then \
	    tail -n 30 $$log; echo "test-seq: FAIL (seed $$seed)"; exit 1; \
	  fi; \
	  grep -E '^(PASS|wjr_seq_tb:)' $$log | sed "s/^/seed $$seed: /"; \
	done

$(SEQ_TB): $(SEQ_RTL) dv/unit/seq/wjr_seq_tb.sv rtl/seq.f mk/seq.mk
	@mkdir -p $(SEQ_BUILD)
	$(VERILATOR) $(SEQ_VFLAGS) --top-module wjr_seq_tb -Mdir $(SEQ_BUILD)/obj \
	  $(SEQ_RTL) dv/unit/seq/wjr_seq_tb.sv > $(SEQ_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(SEQ_BUILD)/build.log; exit 1; }
	+@$(call tb_make,$(SEQ_BUILD)/obj,Vwjr_seq_tb,)
