# ============================================================================
# faultcov.mk : Fixture-core netlist, LBIST loads and fault coverage
# ============================================================================

FAULTCOV_BUILD    := $(BUILD_DIR)/faultcov
FAULTCOV_PYTHON   ?= python3
FAULTCOV_FILELIST ?= rtl/wjr_fixture_core.f
FAULTCOV_PKG      ?= rtl/fixture/wjr_fixture_pkg.sv
FAULTCOV_NETLIST  := $(FAULTCOV_BUILD)/fixture_gates.v
FAULTCOV_HARNESS  := $(FAULTCOV_BUILD)/harness/wjr_faultcov_loads
FAULTCOV_SCRIPT   := scripts/faultcov.py
FAULTCOV_SCRIPTS  := $(FAULTCOV_SCRIPT) scripts/faultcov_netlist.py scripts/faultcov_sim.py

FAULTCOV_SOURCES  := $(shell grep -hv '^\s*//' $(FAULTCOV_FILELIST) 2>/dev/null | grep '\.sv')
FAULTCOV_SYN      := syn/fixture/wjr_fixture_gates.tcl syn/fixture/wjr_fixture_cells.v \
                     syn/fixture/wjr_fixture_lib.v
FAULTCOV_MODEL    := rtl/pkg/wjr_lbist_pkg.sv rtl/pkg/wjr_lbist_tables_pkg.sv $(FAULTCOV_PKG) \
                     dv/model/wjr_ref_pkg.sv dv/faultcov/wjr_faultcov_loads.sv
FAULTCOV_VFLAGS   := --binary -O2 -j 2 -Wno-fatal -Wno-lint -Wno-style
FAULTCOV_CHECK    := $(FAULTCOV_BUILD)/rtl_check/wjr_faultcov_rtl_check
FAULTCOV_CHECK_VFLAGS := --binary --timing --assert --timescale 1ns/1ps -j 2 -O2 \
                         -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                         -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD

# Top-level LBIST test: loads and captures of its own configuration
FAULTCOV_CASE_ARGS     := dv/tests/cases/fixture_lbist.args
FAULTCOV_CASE_DIR      := $(FAULTCOV_BUILD)/lbist_case
FAULTCOV_CASE_LOADS    := $(FAULTCOV_CASE_DIR)/loads.hex
FAULTCOV_CASE_CAPTURES := $(FAULTCOV_CASE_DIR)/captures.hex

# The same with weighted fill on the loads of seed entry 1
FAULTCOV_WCASE_ARGS     := dv/tests/cases/fixture_lbist_weighted.args
FAULTCOV_WCASE_DIR      := $(FAULTCOV_BUILD)/lbist_weighted
FAULTCOV_WCASE_LOADS    := $(FAULTCOV_WCASE_DIR)/loads.hex
FAULTCOV_WCASE_CAPTURES := $(FAULTCOV_WCASE_DIR)/captures.hex

# Full measurement. The seed table is the one of the top-level test, and by
# default the seeds are never reloaded, because 16 entries reloaded every R
# patterns repeat the whole set after 16 x R patterns. No chain group is
# masked in the LBIST run, so the MISR observes every cell.
FAULTCOV_PATTERNS ?= 16384
FAULTCOV_RELOAD   ?= 0
FAULTCOV_PROGRAM  ?= 0:4,1:4,2:4,3:4
FAULTCOV_JOBS     ?= 2
FAULTCOV_MASKED   ?= 0
FAULTCOV_FULL_DIR := $(FAULTCOV_BUILD)/full
FAULTCOV_REPORT   := $(FAULTCOV_BUILD)/report.txt

# Weighted fill: a case file of the 32 group codes and the WEIGHT_ENABLE bits
# of the seed entries in hexadecimal. The weighted program loads patterns
# 8192 and up weighted from entry 1:
#   make faultcov FAULTCOV_WEIGHTS=$(FAULTCOV_WEIGHTED_CASE) FAULTCOV_WEIGHT_ENABLE=2 \
#     FAULTCOV_RELOAD=8192
FAULTCOV_WEIGHTED_CASE := dv/tests/cases/fixture_weights.txt
FAULTCOV_WEIGHTS       ?=
FAULTCOV_WEIGHT_ENABLE ?= 0

# The shift simulation runs the windows of the first patterns only, each
# window needing the scan inputs of its own load and of the next one
FAULTCOV_SHIFT_PATTERNS ?= 1024

.PHONY: faultcov faultcov-case faultcov-netlist faultcov-always faultcov-rtl-check \
        test-faultcov-rtl

TEST_TARGETS += test-faultcov-rtl

# ============================================================================
# Netlist
# ============================================================================
faultcov-netlist: $(FAULTCOV_NETLIST)

$(FAULTCOV_NETLIST): $(FAULTCOV_FILELIST) $(FAULTCOV_SOURCES) $(FAULTCOV_SYN)
	@mkdir -p $(FAULTCOV_BUILD)
	@rm -f $@
	@TMPDIR=/tmp FIXTURE_FILELIST=$(FAULTCOV_FILELIST) FIXTURE_NETLIST=$@.tmp \
	  $(YOSYS) -q -l $(FAULTCOV_BUILD)/yosys.log -c syn/fixture/wjr_fixture_gates.tcl \
	  > /dev/null 2>&1 || { tail -n 30 $(FAULTCOV_BUILD)/yosys.log; \
	  echo "FAIL faultcov: Yosys netlist of $(FAULTCOV_FILELIST)"; exit 1; }
	@mv $@.tmp $@
	@mv $@.tmp.stat $@.stat

# ============================================================================
# Reference-model loads
# ============================================================================
$(FAULTCOV_HARNESS): $(FAULTCOV_MODEL)
	@mkdir -p $(dir $@)
	@$(VERILATOR) $(FAULTCOV_VFLAGS) --top-module wjr_faultcov_loads -Mdir $(dir $@)obj \
	  -o ../$(notdir $@) $(FAULTCOV_MODEL) > $(dir $@)build.log 2>&1 \
	  || { tail -n 40 $(dir $@)build.log; echo "FAIL faultcov: harness build"; exit 1; }

# $(call faultcov_loads,DIR,PLUSARGS): loads.hex, scan_in.hex and layout.txt in DIR
define faultcov_loads
	@mkdir -p $(1)
	@rm -f $(1)/loads.hex
	@$(FAULTCOV_HARNESS) $(2) +LOADS=$(1)/loads.hex.tmp +LAYOUT=$(1)/layout.txt \
	  +SCAN_IN=$(1)/scan_in.hex \
	  > $(1)/loads.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS wjr_faultcov_loads' $(1)/loads.log; then \
	    tail -n 20 $(1)/loads.log; echo "FAIL faultcov: loads in $(1)"; exit 1; fi
	@mv $(1)/loads.hex.tmp $(1)/loads.hex
endef

# ============================================================================
# Top-level test files
# ============================================================================
faultcov-case: $(FAULTCOV_CASE_LOADS) $(FAULTCOV_CASE_CAPTURES) $(FAULTCOV_WCASE_LOADS) \
               $(FAULTCOV_WCASE_CAPTURES)

$(FAULTCOV_CASE_LOADS): $(FAULTCOV_HARNESS) $(FAULTCOV_CASE_ARGS)
	$(call faultcov_loads,$(FAULTCOV_CASE_DIR),$(shell cat $(FAULTCOV_CASE_ARGS)))

# $(call faultcov_captures,DIR,ARGS): captures.hex in DIR from its loads.hex
define faultcov_captures
	@rm -f $(1)/captures.hex
	@$(FAULTCOV_PYTHON) $(FAULTCOV_SCRIPT) capture --netlist $(FAULTCOV_NETLIST) \
	  --layout $(1)/layout.txt --loads $(1)/loads.hex \
	  --args $(2) --captures $(1)/captures.hex.tmp > $(1)/capture.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL)' $(1)/capture.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS faultcov capture' $(1)/capture.log; \
	  then tail -n 20 $(1)/capture.log; echo "FAIL faultcov: captures"; exit 1; fi
	@mv $(1)/captures.hex.tmp $(1)/captures.hex
endef

$(FAULTCOV_CASE_CAPTURES): $(FAULTCOV_CASE_LOADS) $(FAULTCOV_NETLIST) $(FAULTCOV_SCRIPTS)
	$(call faultcov_captures,$(FAULTCOV_CASE_DIR),$(FAULTCOV_CASE_ARGS))

$(FAULTCOV_WCASE_LOADS): $(FAULTCOV_HARNESS) $(FAULTCOV_WCASE_ARGS) $(FAULTCOV_WEIGHTED_CASE)
	$(call faultcov_loads,$(FAULTCOV_WCASE_DIR),$(shell cat $(FAULTCOV_WCASE_ARGS)))

$(FAULTCOV_WCASE_CAPTURES): $(FAULTCOV_WCASE_LOADS) $(FAULTCOV_NETLIST) $(FAULTCOV_SCRIPTS)
	$(call faultcov_captures,$(FAULTCOV_WCASE_DIR),$(FAULTCOV_WCASE_ARGS))

# ============================================================================
# Captures against the RTL
# ============================================================================
# The fixture RTL is loaded and unloaded through its chains, runs the capture
# program and must end in the state of every line of the captures file.
$(FAULTCOV_CHECK): $(FAULTCOV_FILELIST) $(FAULTCOV_SOURCES) dv/faultcov/wjr_faultcov_rtl_check.sv
	@mkdir -p $(dir $@)
	@$(VERILATOR) $(FAULTCOV_CHECK_VFLAGS) --top-module wjr_faultcov_rtl_check -Mdir $(dir $@)obj \
	  -o ../$(notdir $@) $(FAULTCOV_SOURCES) dv/faultcov/wjr_faultcov_rtl_check.sv \
	  > $(dir $@)build.log 2>&1 \
	  || { tail -n 40 $(dir $@)build.log; echo "FAIL faultcov: RTL check build"; exit 1; }

# $(call faultcov_rtl_check,DIR,PATTERNS,PROGRAM,NAME)
define faultcov_rtl_check
	@$(FAULTCOV_CHECK) +PATTERNS=$(2) +PROGRAM=$(3) +LOADS=$(1)/loads.hex \
	  +CAPTURES=$(1)/captures.hex > $(1)/rtl_check.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL|ERROR)|%Error' $(1)/rtl_check.log | head -n 8; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS wjr_faultcov_rtl_check' $(1)/rtl_check.log; then \
	    echo "FAIL $(4): the RTL does not end in the captured state"; exit 1; fi
endef

test-faultcov-rtl: $(FAULTCOV_CHECK) $(FAULTCOV_CASE_LOADS) $(FAULTCOV_CASE_CAPTURES) \
                  $(FAULTCOV_WCASE_LOADS) $(FAULTCOV_WCASE_CAPTURES)
	$(call faultcov_rtl_check,$(FAULTCOV_CASE_DIR),$(shell sed -n 's/^+PATTERNS=//p' \
	  $(FAULTCOV_CASE_ARGS)),$(shell sed -n 's/^+PROGRAM=//p' $(FAULTCOV_CASE_ARGS)),$@)
	$(call faultcov_rtl_check,$(FAULTCOV_WCASE_DIR),$(shell sed -n 's/^+PATTERNS=//p' \
	  $(FAULTCOV_WCASE_ARGS)),$(shell sed -n 's/^+PROGRAM=//p' $(FAULTCOV_WCASE_ARGS)),$@)
	@echo "PASS $@: the fixture RTL ends every pattern of both top-level cases in the captured state"

# ============================================================================
# Full measurement
# ============================================================================
faultcov-always:

FAULTCOV_FULL_ARGS = +PATTERNS=$(FAULTCOV_PATTERNS) +RELOAD=$(FAULTCOV_RELOAD) \
                     +PROGRAM=$(FAULTCOV_PROGRAM) $(shell grep '^+SEEDS=' $(FAULTCOV_CASE_ARGS)) \
                     $(if $(FAULTCOV_WEIGHTS),+WEIGHTS=$(FAULTCOV_WEIGHTS)) \
                     +WEIGHT_ENABLE=$(FAULTCOV_WEIGHT_ENABLE) \
                     +SHIFT=$(FAULTCOV_FULL_DIR)/shift.hex \
                     +SHIFT_LOADS=$(shell echo $$(($(FAULTCOV_SHIFT_PATTERNS) + 1)))

# Rebuilt on every run, because it depends on the make variables above
$(FAULTCOV_FULL_DIR)/loads.hex: $(FAULTCOV_HARNESS) $(FAULTCOV_CASE_ARGS) $(FAULTCOV_WEIGHTS) \
                                faultcov-always
	$(call faultcov_loads,$(FAULTCOV_FULL_DIR),$(FAULTCOV_FULL_ARGS))

# The first and the last patterns of the full set under its own program. The
# last ones are weighted in a program that ends with a weighted entry.
FAULTCOV_SAMPLE       := 256
FAULTCOV_SAMPLE_COUNT := 512
FAULTCOV_SAMPLE_DIR   := $(FAULTCOV_BUILD)/sample

faultcov-rtl-check: $(FAULTCOV_CHECK) $(FAULTCOV_FULL_DIR)/loads.hex $(FAULTCOV_NETLIST)
	@mkdir -p $(FAULTCOV_SAMPLE_DIR)
	@{ head -n $(FAULTCOV_SAMPLE) $(FAULTCOV_FULL_DIR)/loads.hex; \
	  tail -n $(FAULTCOV_SAMPLE) $(FAULTCOV_FULL_DIR)/loads.hex; } \
	  > $(FAULTCOV_SAMPLE_DIR)/loads.hex
	@$(FAULTCOV_PYTHON) $(FAULTCOV_SCRIPT) capture --netlist $(FAULTCOV_NETLIST) \
	  --layout $(FAULTCOV_FULL_DIR)/layout.txt --loads $(FAULTCOV_SAMPLE_DIR)/loads.hex \
	  --program $(FAULTCOV_PROGRAM) --captures $(FAULTCOV_SAMPLE_DIR)/captures.hex \
	  > $(FAULTCOV_SAMPLE_DIR)/capture.log 2>&1 \
	  || { tail -n 20 $(FAULTCOV_SAMPLE_DIR)/capture.log; echo "FAIL faultcov: captures"; exit 1; }
	$(call faultcov_rtl_check,$(FAULTCOV_SAMPLE_DIR),$(FAULTCOV_SAMPLE_COUNT),$(FAULTCOV_PROGRAM),$@)

faultcov: $(FAULTCOV_NETLIST) $(FAULTCOV_FULL_DIR)/loads.hex faultcov-rtl-check
	@$(FAULTCOV_PYTHON) $(FAULTCOV_SCRIPT) coverage --netlist $(FAULTCOV_NETLIST) \
	  --layout $(FAULTCOV_FULL_DIR)/layout.txt --loads $(FAULTCOV_FULL_DIR)/loads.hex \
	  --scan-in $(FAULTCOV_FULL_DIR)/scan_in.hex --patterns $(FAULTCOV_PATTERNS) \
	  --shift $(FAULTCOV_FULL_DIR)/shift.hex --shift-patterns $(FAULTCOV_SHIFT_PATTERNS) \
	  --program $(FAULTCOV_PROGRAM) --masked-groups $(FAULTCOV_MASKED) --jobs $(FAULTCOV_JOBS) \
	  --cache-dir $(FAULTCOV_BUILD)/cache \
	  --report $(FAULTCOV_REPORT) --undetected $(FAULTCOV_BUILD)/undetected.txt 2>&1 \
	  | tee $(FAULTCOV_BUILD)/coverage.log; \
	  status=$${PIPESTATUS[0]}; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS faultcov coverage' $(FAULTCOV_BUILD)/coverage.log; \
	  then echo "FAIL faultcov: coverage run"; exit 1; fi
