# ============================================================================
# coverage.mk : Line and branch coverage of the shipped RTL
# ============================================================================

COVERAGE_DIR     ?= $(BUILD_DIR)/coverage
COVERAGE_JOBS    ?= $(TEST_JOBS)
COVERAGE_GOAL    ?= 90
COVERAGE_PYTHON  ?= python3
COVERAGE_MERGE   ?= verilator_coverage
COVERAGE_VLT     := dv/coverage/wjr_coverage.vlt
COVERAGE_EXCLUDE := dv/coverage/exclusions.txt
COVERAGE_SCRIPT  := dv/coverage/coverage_report.py
COVERAGE_MERGED  := $(COVERAGE_DIR)/merged.dat
COVERAGE_REPORT  := $(COVERAGE_DIR)/report.txt
COVERAGE_LISTS   := rtl/wjr_lbist_cc.f rtl/wjr_lbist_cam.f
COVERAGE_PKG     := dv/coverage/wjr_cov_pkg.sv
COVERAGE_POINTS  := $(COVERAGE_PKG) $(filter-out $(COVERAGE_PKG),$(sort $(wildcard dv/coverage/wjr_cov_*.sv)))
COVERAGE_HEADERS := $(wildcard dv/coverage/*.svh)

# Cover modules of units and testbenches that only one build holds
COVERAGE_CAM_ONLY := dv/coverage/wjr_cov_tap_fsm.sv dv/coverage/wjr_cov_tb_cam.sv \
                     dv/coverage/wjr_cov_tester.sv
COVERAGE_CC_ONLY  := dv/coverage/wjr_cov_tb_cc.sv dv/coverage/wjr_cov_stream.sv \
                     dv/coverage/wjr_cov_compare.sv

# Block and branch points of the RTL, and the cover points bound into it.
# Both top-level testbenches are built this way once, make test runs every
# seed on them, and every run writes its own data file.
COVERAGE_VFLAGS    := --coverage-line --coverage-user -Idv/coverage $(COVERAGE_VLT)
COVERAGE_MAKE_ARGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COVERAGE_CC_SRC    := $(filter-out $(COVERAGE_CAM_ONLY),$(COVERAGE_POINTS))
COVERAGE_CAM_SRC   := $(filter-out $(COVERAGE_CC_ONLY),$(COVERAGE_POINTS))
COVERAGE_DEPS      := $(COVERAGE_VLT) $(COVERAGE_POINTS) $(COVERAGE_HEADERS) mk/coverage.mk

# Cover points and covergroup bins (names or patterns) that no test hits yet,
# each group a line of the known issues in the README. They are reported but
# do not fail the target.
COVERAGE_KNOWN_ISSUES :=

# Every target of make test that runs a top-level testbench, on all its
# seeds. The targets are found by their binary, so a new test joins by
# itself. The seeds of an LBIST test are those of its -runs target.
COVERAGE_TESTS  = $(foreach target,$(sort $(TEST_TARGETS) $(TEST_KNOWN_ISSUES)),$(if \
                    $(filter $(COVERAGE_BINS),$(SIM_BINARY_$(target))),$(target)))
COVERAGE_RUNS   = $(sort $(foreach target,$(COVERAGE_TESTS) $(addsuffix -runs,$(COVERAGE_TESTS)), \
                    $(foreach seed,$(SIM_SEEDS_$(target)),$(target)_seed$(seed))))

# Longest runs first, by the run times that the last runs left, then the
# targets without a time by name
COVERAGE_TIMED  = $(shell cat $(BUILD_DIR)/runs/*.time 2>/dev/null | grep '^[0-9]* ' \
                    | sed 's@/seed[0-9]*@@; s@-runs @ @' | sort -k1,1nr \
                    | awk '!seen[$$2]++ { print $$2 }')
COVERAGE_ORDER  = $(filter $(COVERAGE_TESTS),$(COVERAGE_TIMED)) \
                  $(filter-out $(COVERAGE_TIMED),$(COVERAGE_TESTS))

.PHONY: coverage coverage-report

# ============================================================================
# Coverage
# ============================================================================
# The runs that make test left are kept where they are newer than their
# binary and inputs, and only the missing or stale ones run. Every goal that
# make reports as failed fails the target, unless it is a run of a listed
# known issue, and the data of a failed run is left out of the merge.
coverage:
	@start=$$(date +%s); mkdir -p $(COVERAGE_DIR); \
	$(MAKE) --no-print-directory --output-sync=target -k -j$(COVERAGE_JOBS) SIM_REUSE=1 \
	  $(COVERAGE_ORDER) 2>&1 | tee $(COVERAGE_DIR)/runs.log; \
	runs_status=$${PIPESTATUS[0]}; \
	$(MAKE) --no-print-directory coverage-report; report_status=$$?; \
	echo "coverage wall time: $$(( $$(date +%s) - start )) s"; \
	failed=""; known=""; \
	for target in $$(sed -n 's/.*\*\*\* \[[^]]*: \([^] ]*\)\] Error.*/\1/p' $(COVERAGE_DIR)/runs.log \
	                 | sed 's@/seed[0-9]*$$@@; s@-runs$$@@' | sort -u); do \
	  case " $(TEST_KNOWN_ISSUES) " in \
	    *" $$target "*) known="$$known $$target";; \
	    *) failed="$$failed $$target";; \
	  esac; \
	done; \
	if [ -n "$$known" ]; then echo "KNOWN ISSUE: runs failed and left out:$$known"; fi; \
	if [ $$runs_status -ne 0 ] && [ -z "$$failed$$known" ]; then \
	  failed=" a build or rule, see $(COVERAGE_DIR)/runs.log"; \
	fi; \
	if [ -n "$$failed" ]; then echo "FAIL coverage: failed runs:$$failed"; exit 1; fi; \
	if [ $$report_status -ne 0 ]; then exit 1; fi

# Merge of the passing runs and the report against the goal. A run without a
# result fails the report, unless its target is a listed known issue.
coverage-report:
	@mkdir -p $(COVERAGE_DIR); data=""; missing=""; failed=0; \
	for run in $(COVERAGE_RUNS); do \
	  status=$(BUILD_DIR)/runs/$$run.status; \
	  if [ ! -s $$status ]; then \
	    target=$${run%_seed*}; \
	    case " $(TEST_KNOWN_ISSUES) " in \
	      *" $$target "*|*" $${target%-runs} "*) ;; \
	      *) missing="$$missing $$run";; \
	    esac; \
	    continue; \
	  fi; \
	  if [ "$$(cat $$status)" != 0 ]; then failed=$$((failed + 1)); continue; fi; \
	  file=$(BUILD_DIR)/runs/$$run.dat; \
	  if [ ! -s $$file ]; then echo "FAIL coverage: no data file $$file"; exit 1; fi; \
	  data="$$data $$file"; \
	done; \
	if [ -n "$$missing" ]; then echo "FAIL coverage: no result of the runs$$missing"; exit 1; fi; \
	if [ -z "$$data" ]; then echo "FAIL coverage: no passing run"; exit 1; fi; \
	echo "coverage: merging the data of $$(echo $$data | wc -w) passing runs, $$failed failed runs left out"; \
	$(COVERAGE_MERGE) --write $(COVERAGE_MERGED) $$data > $(COVERAGE_DIR)/merge.log 2>&1 \
	  || { tail -n 20 $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }; \
	$(COVERAGE_PYTHON) $(COVERAGE_SCRIPT) --data $(COVERAGE_MERGED) \
	  --exclude $(COVERAGE_EXCLUDE) --goal $(COVERAGE_GOAL) --report $(COVERAGE_REPORT) \
	  $(foreach point,$(COVERAGE_KNOWN_ISSUES),--known '$(point)') $(COVERAGE_LISTS)
