# ============================================================================
# slice.mk : Partition slice tables, lint and smoke test
# ============================================================================

SLICE_BUILD := $(BUILD_DIR)/slice
SLICE_SEED  ?= 5

SLICE_VFLAGS := $(TB_CC_FLAGS) --assert --timescale 1ns/1ps \
                --x-assign unique --x-initial unique -O2 -j 2 \
                -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD

SLICE_RUN := +verilator+rand+reset+2 +verilator+seed+$(SLICE_SEED) +SEED=$(SLICE_SEED)

SLICE_RTL  := rtl/common/wjr_assert_off.sv $(shell grep -hv '^\s*//' rtl/slice.f | grep '\.sv')
SLICE_TB   := dv/model/wjr_ref_pkg.sv dv/unit/slice/wjr_slice_tb.sv
SLICE_RACE_TB := dv/unit/slice/wjr_slice_race_tb.sv

# Each build runs a different partition, so its salt is checked too
SLICE_PARAMS_512 := -GPARTITION_INDEX=3
SLICE_PARAMS_128 := -GPARTITION_INDEX=7
SLICE_VLT  := dv/unit/slice/wjr_slice_lint.vlt

.PHONY: test-slice test-slice-tables test-slice-lint test-slice-512 test-slice-128 test-slice-race
TEST_TARGETS += test-slice

test-slice: test-slice-tables test-slice-lint test-slice-512 test-slice-128 test-slice-race

# Regenerates the tables, repeats every check of the generator and fails if
# a committed output differs
test-slice-tables:
	python3 scripts/gen_tables.py --check

test-slice-lint: $(SLICE_RTL) rtl/slice.f $(SLICE_VLT)
	$(VERILATOR) --lint-only -Wall $(SLICE_VLT) $(SLICE_RTL) --top-module wjr_partition_slice
	$(VERILATOR) --lint-only -Wall $(SLICE_VLT) $(SLICE_RTL) --top-module wjr_partition_slice \
	  -GNUM_CHAINS=128 -GPARTITION_INDEX=7
	slang --top wjr_partition_slice $(SLICE_RTL)

$(SLICE_BUILD)/%/Vwjr_slice_tb: $(SLICE_RTL) $(SLICE_TB) rtl/slice.f
	@mkdir -p $(SLICE_BUILD)/$*
	$(VERILATOR) $(SLICE_VFLAGS) --top-module wjr_slice_tb -GNUM_CHAINS=$* -Mdir $(SLICE_BUILD)/$*/obj \
	  $(SLICE_PARAMS_$*) -o ../Vwjr_slice_tb $(SLICE_RTL) $(SLICE_TB) > $(SLICE_BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(SLICE_BUILD)/$*/build.log; exit 1; }
	+@$(call tb_make,$(SLICE_BUILD)/$*/obj,Vwjr_slice_tb,)

# Each run fails unless it exits cleanly and its PASS line appears
test-slice-512 test-slice-128: test-slice-%: $(SLICE_BUILD)/%/Vwjr_slice_tb
	$< $(SLICE_RUN) > $(SLICE_BUILD)/$*/test.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR)|%Error|%Warning' $(SLICE_BUILD)/$*/test.log | head -40; \
	  [ $$status -eq 0 ] && grep -q '^PASS wjr_slice_tb:' $(SLICE_BUILD)/$*/test.log || { echo "FAIL wjr_slice_tb ($* chains): no PASS line (exit $$status)"; exit 1; }

# Core registers that change at a core edge raising clk_shift, and a core
# reset in a load, at every ratio of the divider
SLICE_RACE_BIN := $(SLICE_BUILD)/race/Vwjr_slice_race_tb

$(SLICE_RACE_BIN): $(SLICE_RTL) $(SLICE_RACE_TB) rtl/slice.f
	@mkdir -p $(SLICE_BUILD)/race
	$(VERILATOR) $(SLICE_VFLAGS) --top-module wjr_slice_race_tb -Mdir $(SLICE_BUILD)/race/obj \
	  -o ../Vwjr_slice_race_tb $(SLICE_RTL) $(SLICE_RACE_TB) > $(SLICE_BUILD)/race/build.log 2>&1 \
	  || { tail -40 $(SLICE_BUILD)/race/build.log; exit 1; }
	+@$(call tb_make,$(SLICE_BUILD)/race/obj,Vwjr_slice_race_tb,)

test-slice-race: $(SLICE_RACE_BIN)
	@for ratio in 2 4 8; do \
	  log=$(SLICE_BUILD)/race/test_$$ratio.log; \
	  $< $(SLICE_RUN) +RATIO=$$ratio > $$log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR)|%Error|%Warning' $$log | head -20; \
	  [ $$status -eq 0 ] && grep -q '^PASS wjr_slice_race_tb:' $$log \
	    || { echo "FAIL wjr_slice_race_tb (ratio $$ratio): no PASS line (exit $$status)"; exit 1; }; \
	done
