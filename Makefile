# ============================================================================
# Makefile : Lint, test, elaboration and formal targets
# ============================================================================

SHELL := /bin/bash

TEST_TARGETS      :=
TEST_KNOWN_ISSUES :=
TEST_BUILDS       :=

include mk/common.mk
include $(filter-out mk/common.mk,$(sort $(wildcard mk/*.mk)))

.DEFAULT_GOAL := all

.PHONY: all lint test elab mutants formal format format-check clean

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
# Every shipped build and every testbench is its own target, and a sub-make
# runs them side by side, the testbench lints first because they take longest
LINT_JOBS ?= $(shell nproc)

LINT_RTL_TARGETS := $(foreach job,$(BUILD_JOBS),lint-rtl-$(lastword $(subst :, ,$(job))))

.PHONY: $(LINT_RTL_TARGETS)

define rtl_lint
lint-rtl-$(2):
	@mkdir -p $$(BUILD_DIR)/lint; log=$$(BUILD_DIR)/lint/$(2); failed=""; \
	$$(VERILATOR) --lint-only -Wall $$(LINT_WAIVERS) --top-module $(2) -f $(1) \
	  > $$$$log.verilator.log 2>&1 || { cat $$$$log.verilator.log; failed="$$$$failed verilator"; }; \
	$$(SLANG) $$(SLANG_FLAGS) --top $(2) -f $(1) \
	  > $$$$log.slang.log 2>&1 || { cat $$$$log.slang.log; failed="$$$$failed slang"; }; \
	if [ -n "$$$$failed" ]; then echo "FAIL lint-rtl-$(2):$$$$failed"; exit 1; fi; \
	echo "PASS lint-rtl-$(2) ($(1))"
endef

$(foreach job,$(BUILD_JOBS),$(eval $(call rtl_lint,$(firstword $(subst :, ,$(job))),$(lastword $(subst :, ,$(job))))))

lint:
	@if [ -z "$(BUILD_JOBS)" ]; then echo "FAIL lint: no file list with a top line"; exit 1; fi; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory --output-sync=target -k -j$(LINT_JOBS) \
	  $(LINT_TB_TARGETS) $(LINT_RTL_TARGETS) format-check; status=$$?; \
	echo "lint wall time: $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "FAIL lint: see the FAIL lines above"; exit 1; fi; \
	echo "PASS lint: $(words $(LINT_RTL_TARGETS)) tops and $(words $(LINT_TB_TARGETS)) testbenches, RTL format"

# ============================================================================
# Tests
# ============================================================================
# Every target runs even after a failure, side by side, and the known issues
# never fail the target. A target listed in both runs as a known issue.
#
# make -j starts the goals in the order given. The testbench builds that
# gate most runs go first, then the targets of the longest runs, longest
# first, so that no long run is left alone at the end.
TEST_LONG := test-top-clock-reset test-lbist-weighted test-top-stream-egress-step \
             test-top-stream-timeout-phases test-lbist-keyon-s60 test-top-stream-egress-last \
             test-top-clock-race test-lbist-keyon-s120 test-lbist-weighted-restart \
             test-top-stream-eight-s60 test-top-stream-eight-s120 test-cam-tap-groups
TEST_ORDER = $(TEST_BUILDS) $(filter $(TEST_TARGETS),$(TEST_LONG)) \
             $(filter-out $(TEST_LONG),$(TEST_TARGETS))

test:
	@$(MAKE) --no-print-directory --output-sync=target -k -j$(TEST_JOBS) \
	  $(filter-out $(TEST_KNOWN_ISSUES),$(TEST_ORDER)); \
	status=$$?; \
	if [ -n "$(strip $(TEST_KNOWN_ISSUES))" ]; then \
	  $(MAKE) --no-print-directory --output-sync=target -k -j$(TEST_JOBS) $(TEST_KNOWN_ISSUES) \
	    || echo "KNOWN ISSUE: a target of $(TEST_KNOWN_ISSUES) failed, as listed in the README"; \
	fi; \
	echo "Longest simulation runs (wall, user and system s):"; \
	cat $(BUILD_DIR)/runs/*.time 2>/dev/null | grep '^[0-9]* ' | sort -rn | head -n 5; \
	if [ $$status -ne 0 ]; then echo "FAIL test: see the FAIL lines above"; exit 1; fi; \
	echo "PASS test: $(words $(filter-out $(TEST_KNOWN_ISSUES),$(TEST_TARGETS))) targets"

# ============================================================================
# Elaboration
# ============================================================================
# Every top is its own target, and a sub-make runs them side by side
ELAB_JOBS ?= $(shell nproc)

ELAB_TARGETS := $(foreach job,$(BUILD_JOBS),elab-$(lastword $(subst :, ,$(job))))

.PHONY: $(ELAB_TARGETS)

define top_elab
elab-$(2):
	@mkdir -p $$(BUILD_DIR)/elab; log=$$(BUILD_DIR)/elab/$(2).log; \
	TMPDIR=/tmp ELAB_FILELIST=$(1) ELAB_TOP=$(2) ELAB_NETLIST=$$(BUILD_DIR)/elab/$(2).il \
	  $$(YOSYS) -q -l $$$$log -c syn/elab.tcl > /dev/null 2>&1 \
	  || { tail -n 30 $$$$log; echo "FAIL elab-$(2) ($(1))"; exit 1; }; \
	echo "PASS elab-$(2) ($(1))"
endef

$(foreach job,$(BUILD_JOBS),$(eval $(call top_elab,$(firstword $(subst :, ,$(job))),$(lastword $(subst :, ,$(job))))))

elab:
	@if [ -z "$(BUILD_JOBS)" ]; then echo "FAIL elab: no file list with a top line"; exit 1; fi; \
	$(MAKE) --no-print-directory --output-sync=target -k -j$(ELAB_JOBS) $(ELAB_TARGETS) \
	  || { echo "FAIL elab: see the FAIL lines above"; exit 1; }; \
	echo "PASS elab: $(words $(BUILD_JOBS)) tops"

# ============================================================================
# Mutants
# ============================================================================
MUTANT_JOBS ?= $(shell nproc)

mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --work $(BUILD_DIR)/mutants

# ============================================================================
# Formal
# ============================================================================
# The proofs run side by side, each on the solver threads of its own setup
FORMAL_JOBS ?= $(shell nproc)

formal:
	@$(MAKE) --no-print-directory --output-sync=target -k -j$(FORMAL_JOBS) $(FORMAL_TARGETS) \
	  || { echo "FAIL formal: see the errors above"; exit 1; }; \
	echo "PASS formal: $(FORMAL_TARGETS)"

# ============================================================================
# Formatting
# ============================================================================
format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format --inplace $(FORMAT_SOURCES)

format-check:
	@failed=""; \
	for file in $(FORMAT_SOURCES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format --verify $$file > /dev/null 2>&1 \
	    || failed="$$failed $$file"; \
	done; \
	if [ -n "$$failed" ]; then echo "Not formatted:$$failed" | tr ' ' '\n'; exit 1; fi; \
	echo "PASS format-check"

clean:
	rm -rf $(BUILD_DIR)
