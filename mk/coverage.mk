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

# Block and branch points of the RTL, and the cover points bound into it. The
# C++ is built at low optimization, because the two builds take twice the CPU
# time of all runs together. The model code stays at -O1, because at -O0 the
# runs take seven to thirteen times as long.
COVERAGE_VFLAGS    := --coverage-line --coverage-user -Idv/coverage $(COVERAGE_VLT)
COVERAGE_MAKE_ARGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Cover points and covergroup bins (names or patterns) that no test hits yet,
# each group a line of the known issues in the README. They are reported but
# do not fail the target.
COVERAGE_KNOWN_ISSUES :=

# The testbench rules do not know the files above, so a binary older than
# any of them is removed before the runs
COVERAGE_BINS     = $(patsubst $(BUILD_DIR)/%,$(COVERAGE_DIR)/%,$(TOP_BIN) $(CAM_BINARY))

# Every target of make test that runs a top-level testbench, one seed each.
# The targets are found by their binary, so a new test joins by itself. The
# inputs that the runs read but do not build with coverage come from the
# build folder of make test.
COVERAGE_SEEDS   := TOP_SEEDS=1 TOP_STREAM_SEEDS=1 TOP_REG_SEEDS=1 LBIST_SEEDS=1 CAM_SEEDS=1 \
                    TOP_COMPARE_ERROR_SEEDS=1
COVERAGE_INPUTS  := FAULTCOV_BUILD=$(BUILD_DIR)/faultcov CAM_PATTERNS=$(BUILD_DIR)/cam/patterns
COVERAGE_TESTS    = $(foreach target,$(sort $(TEST_TARGETS) $(TEST_KNOWN_ISSUES)),$(if \
                      $(filter $(TOP_BIN) $(CAM_BINARY),$(SIM_BINARY_$(target))),$(target)))

# Longest runs first, by the run times that make test and the last coverage
# run left (the longest seed of each target), then the targets without a
# time by name. Make starts the goals in this order, so the testbench of the
# longest run is built first and no long run is left to start last.
COVERAGE_TIMED    = $(shell cat $(BUILD_DIR)/runs/*.time $(COVERAGE_DIR)/runs/*.time 2>/dev/null \
                      | sed 's@/seed[0-9]*$$@@; s@-runs$$@@' | sort -k1,1nr \
                      | awk '!seen[$$2]++ { print $$2 }')
COVERAGE_ORDER    = $(filter $(COVERAGE_TESTS),$(COVERAGE_TIMED)) \
                    $(filter-out $(COVERAGE_TIMED),$(COVERAGE_TESTS))

.PHONY: coverage coverage-report

# ============================================================================
# Instrumented runs
# ============================================================================
# The runs are the targets of the test files, made again in a second make
# whose build folder is the coverage folder. There the testbenches are built
# with coverage and every run writes its own data file beside its log.
ifdef COVERAGE_RUN

define coverage_newline


endef

$(eval define coverage_sim_seed$(coverage_newline)$(value sim_seed)$(coverage_newline)endef)

define sim_seed
$(call coverage_sim_seed,$(1),$(2),$(3),$(4),$(5) +verilator+coverage+file+$(BUILD_DIR)/runs/$(1)_seed$(4).dat)
endef

$(COVERAGE_DIR)/%: TOP_VFLAGS += $(COVERAGE_VFLAGS)
$(COVERAGE_DIR)/%: CAM_VFLAGS += $(COVERAGE_VFLAGS)
$(COVERAGE_DIR)/%: TOP_EXTRA_SRC += $(filter-out $(COVERAGE_CAM_ONLY),$(COVERAGE_POINTS))
$(COVERAGE_DIR)/%: CAM_EXTRA_SRC += $(filter-out $(COVERAGE_CC_ONLY),$(COVERAGE_POINTS))
$(COVERAGE_DIR)/%: TOP_MAKE_ARGS += $(COVERAGE_MAKE_ARGS)
$(COVERAGE_DIR)/%: CAM_MAKE_ARGS += $(COVERAGE_MAKE_ARGS)

endif

# ============================================================================
# Coverage
# ============================================================================
# A failed run fails the target, unless the target is a listed known issue,
# and its data is left out of the merge either way.
coverage:
	@start=$$(date +%s); \
	rm -rf $(COVERAGE_DIR)/runs; mkdir -p $(COVERAGE_DIR)/runs; \
	for bin in $(COVERAGE_BINS); do \
	  for file in $(COVERAGE_VLT) $(COVERAGE_POINTS) $(COVERAGE_HEADERS) mk/coverage.mk; do \
	    if [ $$file -nt $$bin ]; then rm -f $$bin; fi; \
	  done; \
	done; \
	nice -n 10 $(MAKE) --no-print-directory --output-sync=target -k -j$(COVERAGE_JOBS) \
	  COVERAGE_RUN=1 BUILD_DIR=$(COVERAGE_DIR) COVERAGE_DIR=$(COVERAGE_DIR) $(COVERAGE_SEEDS) \
	  $(COVERAGE_INPUTS) \
	  $(COVERAGE_ORDER) 2>&1 | tee $(COVERAGE_DIR)/runs.log; \
	runs_status=$${PIPESTATUS[0]}; \
	$(MAKE) --no-print-directory coverage-report; report_status=$$?; \
	echo "coverage wall time: $$(( $$(date +%s) - start )) s"; \
	failed=""; known=""; \
	for target in $$(sed -n 's/^FAIL \(test-[^ :]*\):.*/\1/p' $(COVERAGE_DIR)/runs.log); do \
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

# Merge of the passing runs and the report against the goal
coverage-report:
	@data=""; for status in $(COVERAGE_DIR)/runs/*.status; do \
	  test "$$(cat $$status)" = 0 || continue; \
	  file=$${status%.status}.dat; \
	  if [ ! -s $$file ]; then echo "FAIL coverage: no data file $$file"; exit 1; fi; \
	  data="$$data $$file"; \
	done; \
	if [ -z "$$data" ]; then echo "FAIL coverage: no passing run"; exit 1; fi; \
	echo "coverage: merging the data of $$(echo $$data | wc -w) passing runs"; \
	$(COVERAGE_MERGE) --write $(COVERAGE_MERGED) $$data > $(COVERAGE_DIR)/merge.log 2>&1 \
	  || { tail -n 20 $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }; \
	$(COVERAGE_PYTHON) $(COVERAGE_SCRIPT) --data $(COVERAGE_MERGED) \
	  --exclude $(COVERAGE_EXCLUDE) --goal $(COVERAGE_GOAL) --report $(COVERAGE_REPORT) \
	  $(foreach point,$(COVERAGE_KNOWN_ISSUES),--known '$(point)') $(COVERAGE_LISTS)
