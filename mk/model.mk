# ============================================================================
# model.mk : Reference model, galois checks and decompressor/MISR unit tests
# ============================================================================

MODEL_BUILD  := $(BUILD_DIR)/model
DECOMP_BUILD := $(BUILD_DIR)/decomp
MISR_BUILD   := $(BUILD_DIR)/misr
MODEL_SEED   ?= 3
MODEL_PYTHON ?= python3

MODEL_VFLAGS := $(TB_CC_FLAGS) --assert --timescale 1ns/1ps \
                --x-assign unique --x-initial unique -O2 -j 2 \
                -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD

MODEL_RUN := +verilator+rand+reset+2 +verilator+seed+$(MODEL_SEED) +SEED=$(MODEL_SEED)

MODEL_PKGS  := rtl/pkg/wjr_lbist_pkg.sv rtl/pkg/wjr_lbist_tables_pkg.sv dv/model/wjr_ref_pkg.sv
MODEL_SLICE := rtl/common/wjr_assert_off.sv $(shell grep -hv '^\s*//' rtl/slice.f 2>/dev/null | grep '\.sv')
MODEL_PY    := $(wildcard dv/py/*.py)

# Shared pattern set of the stream and tester tests
PATTERN_ARGS ?= --lengths 32 --chains 512 --patterns 4

.PHONY: test-polys test-model test-decomp test-misr test-encoding encoding model-patterns
TEST_TARGETS += test-polys test-model test-decomp test-misr test-encoding

# Fails unless the PASS line of $(2) appears in log $(1)
define model_pass
	grep -E '^(PASS|FAIL|ERROR)|%Error' $(1) | head -40; \
	  grep -q '^PASS $(2)' $(1) || { echo "FAIL $(2): no PASS line"; exit 1; }
endef

# ============================================================================
# Polynomials and tables
# ============================================================================
test-polys:
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_PYTHON) dv/py/check_polys.py > $(MODEL_BUILD)/polys.log 2>&1; \
	  $(call model_pass,$(MODEL_BUILD)/polys.log,check_polys)

# ============================================================================
# Reference model against the galois matrix model
# ============================================================================
$(MODEL_BUILD)/selftest/Vwjr_ref_selftest: $(MODEL_PKGS) dv/model/wjr_ref_selftest.sv
	@mkdir -p $(MODEL_BUILD)/selftest
	$(VERILATOR) $(MODEL_VFLAGS) --top-module wjr_ref_selftest -Mdir $(MODEL_BUILD)/selftest/obj \
	  -o ../Vwjr_ref_selftest $^ > $(MODEL_BUILD)/selftest/build.log 2>&1 \
	  || { tail -40 $(MODEL_BUILD)/selftest/build.log; exit 1; }
	+@$(call tb_make,$(MODEL_BUILD)/selftest/obj,Vwjr_ref_selftest,)

test-model: $(MODEL_BUILD)/selftest/Vwjr_ref_selftest
	$(MODEL_PYTHON) dv/py/encode.py patterns --lengths 20,13 --chains 128 --patterns 3 --ragged 4 \
	  --out $(MODEL_BUILD)/selftest/patterns > $(MODEL_BUILD)/selftest/patterns.log 2>&1; \
	  $(call model_pass,$(MODEL_BUILD)/selftest/patterns.log,encode patterns)
	$< $(MODEL_RUN) +dump=$(MODEL_BUILD)/selftest.trace +patterns=$(MODEL_BUILD)/selftest/patterns \
	  > $(MODEL_BUILD)/selftest/run.log 2>&1; \
	  $(call model_pass,$(MODEL_BUILD)/selftest/run.log,wjr_ref_selftest)
	$(MODEL_PYTHON) dv/py/check_model.py $(MODEL_BUILD)/selftest.trace > $(MODEL_BUILD)/check_model.log 2>&1; \
	  $(call model_pass,$(MODEL_BUILD)/check_model.log,check_model)

# ============================================================================
# Decompressor unit test
# ============================================================================
$(DECOMP_BUILD)/Vwjr_decomp_tb: $(MODEL_PKGS) $(MODEL_SLICE) rtl/slice.f dv/unit/decomp/wjr_decomp_tb.sv
	@mkdir -p $(DECOMP_BUILD)
	$(VERILATOR) $(MODEL_VFLAGS) --top-module wjr_decomp_tb -Mdir $(DECOMP_BUILD)/obj \
	  -o ../Vwjr_decomp_tb $(MODEL_SLICE) dv/model/wjr_ref_pkg.sv dv/unit/decomp/wjr_decomp_tb.sv \
	  > $(DECOMP_BUILD)/build.log 2>&1 || { tail -40 $(DECOMP_BUILD)/build.log; exit 1; }
	+@$(call tb_make,$(DECOMP_BUILD)/obj,Vwjr_decomp_tb,)

test-decomp: $(DECOMP_BUILD)/Vwjr_decomp_tb
	$< $(MODEL_RUN) +trace=$(DECOMP_BUILD)/trace.txt > $(DECOMP_BUILD)/test.log 2>&1; \
	  $(call model_pass,$(DECOMP_BUILD)/test.log,wjr_decomp_tb)
	$(MODEL_PYTHON) dv/py/check_decomp.py $(DECOMP_BUILD)/trace.txt > $(DECOMP_BUILD)/check.log 2>&1; \
	  $(call model_pass,$(DECOMP_BUILD)/check.log,check_decomp)

# ============================================================================
# Compactor and MISR unit test
# ============================================================================
$(MISR_BUILD)/Vwjr_misr_tb: $(MODEL_PKGS) $(MODEL_SLICE) rtl/slice.f dv/unit/misr/wjr_misr_tb.sv
	@mkdir -p $(MISR_BUILD)
	$(VERILATOR) $(MODEL_VFLAGS) --top-module wjr_misr_tb -Mdir $(MISR_BUILD)/obj \
	  -o ../Vwjr_misr_tb $(MODEL_SLICE) dv/model/wjr_ref_pkg.sv dv/unit/misr/wjr_misr_tb.sv \
	  > $(MISR_BUILD)/build.log 2>&1 || { tail -40 $(MISR_BUILD)/build.log; exit 1; }
	+@$(call tb_make,$(MISR_BUILD)/obj,Vwjr_misr_tb,)

test-misr: $(MISR_BUILD)/Vwjr_misr_tb
	$< $(MODEL_RUN) +dump=$(MISR_BUILD)/misr.dump > $(MISR_BUILD)/test.log 2>&1; \
	  $(call model_pass,$(MISR_BUILD)/test.log,wjr_misr_tb)
	$(MODEL_PYTHON) dv/py/misr_div.py --self-test $(MISR_BUILD)/misr.dump > $(MISR_BUILD)/division.log 2>&1; \
	  $(call model_pass,$(MISR_BUILD)/division.log,misr_div)

# ============================================================================
# Cube encoding
# ============================================================================
# The solver against the dense galois solve, then the rates. The rate figures
# are reported against the target and never fail the run. The test run draws
# 300 cubes per figure, the encoding table 2,000 (about 100 s on an idle
# machine).
ENCODING_TEST_CUBES ?= 300
ENCODING_CUBES      ?= 2000

# $(call encode_rates,CUBES,REPORT)
define encode_rates
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_PYTHON) dv/py/encode.py rates --cubes $(1) > $(2) 2>&1; status=$$?; \
	  cat $(2); \
	  [ $$status -eq 0 ] && grep -q '^PASS encode rates' $(2) \
	  || { echo "FAIL encoding: the rate run did not complete"; exit 1; }
endef

test-encoding:
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_PYTHON) dv/py/encode.py check > $(MODEL_BUILD)/encode_check.log 2>&1; \
	  $(call model_pass,$(MODEL_BUILD)/encode_check.log,encode check)
	$(call encode_rates,$(ENCODING_TEST_CUBES),$(MODEL_BUILD)/encoding_test.txt)

encoding:
	$(call encode_rates,$(ENCODING_CUBES),$(MODEL_BUILD)/encoding.txt)

model-patterns:
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_PYTHON) dv/py/encode.py patterns $(PATTERN_ARGS) --out $(MODEL_BUILD)/patterns \
	  > $(MODEL_BUILD)/patterns.log 2>&1; \
	  $(call model_pass,$(MODEL_BUILD)/patterns.log,encode patterns)
