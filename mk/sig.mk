# ============================================================================
# sig.mk : Snapshot store, checkpoint compare and fail path unit tests
# ============================================================================

SIG_BUILD := $(BUILD_DIR)/sig
SIG_SEEDS ?= 1 2

SIG_VFLAGS := $(TB_CC_FLAGS) --assert --timescale 1ns/1ps \
              --x-assign unique --x-initial unique -O2 -j 2 \
              -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD
SIG_MAKE_ARGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

SIG_RTL := rtl/pkg/wjr_lbist_pkg.sv rtl/pkg/wjr_lbist_tables_pkg.sv rtl/pkg/wjr_lbist_regs_pkg.sv \
           rtl/sig/wjr_sig_pkg.sv rtl/common/wjr_assert_off.sv rtl/common/wjr_sync_bit.sv \
           rtl/common/wjr_sync_toggle.sv rtl/common/wjr_ram_1r1w.sv rtl/common/wjr_fifo_dc.sv \
           rtl/sig/wjr_ckpt_walk.sv \
           rtl/sig/wjr_snap_write.sv rtl/sig/wjr_snap_read.sv rtl/sig/wjr_sig.sv \
           rtl/ctrl/wjr_fail_group_queue.sv rtl/ctrl/wjr_fail_collect.sv
SIG_TB  := dv/unit/sig/wjr_sig_tb.sv
COLLECT_TB := dv/unit/sig/wjr_fail_collect_tb.sv
COLLECT_RTL := $(filter-out rtl/sig/%,$(SIG_RTL)) rtl/ctrl/wjr_fail_log.sv

.PHONY: test-sig test-sig-lint $(foreach seed,$(SIG_SEEDS),test-sig-seed$(seed)) \
        $(foreach seed,$(SIG_SEEDS),test-collect-seed$(seed))
TEST_TARGETS += test-sig

test-sig: test-sig-lint $(foreach seed,$(SIG_SEEDS),test-sig-seed$(seed)) \
          $(foreach seed,$(SIG_SEEDS),test-collect-seed$(seed))

test-sig-lint: $(SIG_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module wjr_sig $(SIG_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module wjr_sig -DWJR_NUM_PARTITIONS=2 $(SIG_RTL)
	slang --top wjr_sig $(SIG_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module wjr_fail_collect $(COLLECT_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module wjr_fail_collect -DWJR_NUM_PARTITIONS=2 \
	  $(COLLECT_RTL)
	slang --top wjr_fail_collect $(COLLECT_RTL)

$(SIG_BUILD)/Vwjr_sig_tb: $(SIG_RTL) $(SIG_TB)
	@mkdir -p $(SIG_BUILD)
	$(VERILATOR) $(SIG_VFLAGS) --top-module wjr_sig_tb -Mdir $(SIG_BUILD)/obj -o ../Vwjr_sig_tb \
	  $(SIG_RTL) $(SIG_TB) > $(SIG_BUILD)/build.log 2>&1 || { tail -40 $(SIG_BUILD)/build.log; exit 1; }
	+@$(call tb_make,$(SIG_BUILD)/obj,Vwjr_sig_tb,$(SIG_MAKE_ARGS))

# Each seed fails unless it exits cleanly, its PASS line appears and no assertion fired
$(foreach seed,$(SIG_SEEDS),test-sig-seed$(seed)): test-sig-seed%: $(SIG_BUILD)/Vwjr_sig_tb
	$< +SEED=$* +verilator+seed+$* +verilator+rand+reset+2 > $(SIG_BUILD)/seed$*.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR)|%Error|%Warning' $(SIG_BUILD)/seed$*.log | head -40; \
	  [ $$status -eq 0 ] && grep -q '^PASS wjr_sig_tb:' $(SIG_BUILD)/seed$*.log && ! grep -q '%Error' $(SIG_BUILD)/seed$*.log \
	  || { echo "FAIL wjr_sig_tb seed $*: no PASS line or an assertion fired (exit $$status)"; exit 1; }

$(SIG_BUILD)/Vwjr_fail_collect_tb: $(COLLECT_RTL) $(COLLECT_TB)
	@mkdir -p $(SIG_BUILD)
	$(VERILATOR) $(SIG_VFLAGS) --top-module wjr_fail_collect_tb -Mdir $(SIG_BUILD)/collect_obj \
	  -o ../Vwjr_fail_collect_tb $(COLLECT_RTL) $(COLLECT_TB) > $(SIG_BUILD)/collect_build.log 2>&1 \
	  || { tail -40 $(SIG_BUILD)/collect_build.log; exit 1; }
	+@$(call tb_make,$(SIG_BUILD)/collect_obj,Vwjr_fail_collect_tb,$(SIG_MAKE_ARGS))

$(foreach seed,$(SIG_SEEDS),test-collect-seed$(seed)): test-collect-seed%: $(SIG_BUILD)/Vwjr_fail_collect_tb
	$< +SEED=$* +verilator+seed+$* +verilator+rand+reset+2 > $(SIG_BUILD)/collect_seed$*.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR)|%Error|%Warning' $(SIG_BUILD)/collect_seed$*.log | head -40; \
	  [ $$status -eq 0 ] && grep -q '^PASS wjr_fail_collect_tb:' $(SIG_BUILD)/collect_seed$*.log && ! grep -q '%Error' $(SIG_BUILD)/collect_seed$*.log \
	  || { echo "FAIL wjr_fail_collect_tb seed $*: no PASS line or an assertion fired (exit $$status)"; exit 1; }
