# ============================================================================
# top_lbist.mk : Top-level LBIST, diagnosis and abort tests
# ============================================================================

LBIST_SEEDS  ?= 1 2
LBIST_DUMP   := $(BUILD_DIR)/runs/lbist
LBIST_PYTHON ?= python3

# $(call lbist_test,TARGET,TEST,RUNS[,PLUSARGS]): the simulation of every
# seed, then the polynomial division of every signature that its runs
# dumped. Each run named in RUNS must have left at least one dump for every
# seed, and a seed removes its own dumps before it starts. Tests without
# dumps use top_test of top.mk.
define lbist_test
$(eval $(call sim_test,$(1)-runs,$(TOP_BIN),$(2),$(LBIST_SEEDS),+DUMP=$(LBIST_DUMP) $(4)))
$(foreach seed,$(LBIST_SEEDS),$(eval SIM_CLEAN_$(1)-runs_seed$(seed) := \
  $(foreach run,$(3),$(LBIST_DUMP)_seed$(seed)_$(run)_p*.txt)))
SIM_BINARY_$(1) := $(TOP_BIN)
TEST_TARGETS += $(1)
.PHONY: $(1)
$(1): $(1)-runs
	@dumps=""; for seed in $(LBIST_SEEDS); do for run in $(3); do \
	  found=$$$$(ls $(LBIST_DUMP)_seed$$$${seed}_$$$${run}_p*.txt 2>/dev/null); \
	  if [ -z "$$$$found" ]; then echo "FAIL $(1): no dump of run $$$$run seed $$$$seed"; exit 1; fi; \
	  dumps="$$$$dumps $$$$found"; done; done; \
	$(LBIST_PYTHON) dv/py/misr_div.py $$$$dumps > $(BUILD_DIR)/runs/$(1)_division.log 2>&1; \
	status=$$$$?; tail -n 3 $(BUILD_DIR)/runs/$(1)_division.log; \
	if [ $$$$status -ne 0 ]; then echo "FAIL $(1): polynomial division"; exit 1; fi; \
	echo "PASS $(1): seeds $(LBIST_SEEDS) match the reference model and the polynomial division"
endef

# ============================================================================
# Tests
# ============================================================================
$(eval $(call lbist_test,test-lbist-single,lbist_single,single_good single_defect))
$(eval $(call lbist_test,test-lbist-keyon,lbist_keyon,keyon))
$(eval $(call lbist_test,test-lbist-keyon-s120,lbist_keyon,keyon_s120,+SHIFT_DIV=1))
$(eval $(call lbist_test,test-lbist-keyon-s60,lbist_keyon,keyon_s60,+SHIFT_DIV=2))
$(eval $(call lbist_test,test-lbist-defect,lbist_defect,defect_good defect_bad))
$(eval $(call lbist_test,test-lbist-restart,lbist_restart,restart_full restart_0 restart_1 restart_2))
$(eval $(call lbist_test,test-lbist-checkpoints,lbist_checkpoints,checkpoints_shared))
$(eval $(call top_test,test-lbist-stream-log,lbist_stream_log,$(LBIST_SEEDS)))
$(eval $(call top_test,test-lbist-abort,lbist_abort,$(LBIST_SEEDS)))
$(eval $(call top_test,test-lbist-abort-phases,lbist_abort_phases,$(LBIST_SEEDS)))
$(eval $(call top_test,test-lbist-reset-width,lbist_reset_width,$(LBIST_SEEDS)))
$(eval $(call top_test,test-lbist-handshake,lbist_handshake,$(LBIST_SEEDS)))
$(eval $(call lbist_test,test-lbist-fail-burst,lbist_fail_burst,burst_start burst_restart burst_close))
$(eval $(call lbist_test,test-lbist-restart-reads,lbist_restart_reads,reads_full reads_busy))
$(eval $(call lbist_test,test-lbist-keyon-full,lbist_keyon_full,keyon_full))

# Weighted fill: phases, restarts and a stream session with weights set
$(eval $(call lbist_test,test-lbist-weighted,lbist_weighted,weighted weighted_lp))
$(eval $(call lbist_test,test-lbist-weighted-restart,lbist_weighted_restart,weight_full weight_restart_0 weight_restart_1))
$(eval $(call top_test,test-stream-weighted,stream_weighted,$(LBIST_SEEDS)))

# Weight enable written while idle on both phases of the shift clock, and
# a core reset after advances 1 to 6 of load 0, each with a following run
$(eval $(call lbist_test,test-lbist-weight-idle,lbist_weight_idle,idle_plain idle_weighted))
$(eval $(call lbist_test,test-lbist-reset-load,lbist_reset_load,$(foreach run,0 1 2 3 4 5,reset_load$(run))))

# ============================================================================
# Fixture core
# ============================================================================
# One configuration serves this test and the fault-coverage rules, which
# build the loads and the gate-level captures that the test reads.
FIXTURE_LBIST_PLUSARGS := +FIXTURE $(shell cat $(FAULTCOV_CASE_ARGS)) \
                          +LOADS=$(FAULTCOV_CASE_LOADS) +CAPTURES=$(FAULTCOV_CASE_CAPTURES)

$(eval $(call lbist_test,test-lbist-fixture,lbist_fixture,fixture_good,$(FIXTURE_LBIST_PLUSARGS)))
$(foreach seed,$(LBIST_SEEDS),test-lbist-fixture-runs/seed$(seed)): $(FAULTCOV_CASE_LOADS) \
                                                                     $(FAULTCOV_CASE_CAPTURES)

# ============================================================================
# Clock control
# ============================================================================
$(eval $(call top_test,test-top-clock-race,clock_race,$(LBIST_SEEDS)))
$(eval $(call top_test,test-top-clock-stop,clock_stop,$(LBIST_SEEDS)))
$(eval $(call top_test,test-top-clock-double,clock_double,$(LBIST_SEEDS)))
$(eval $(call top_test,test-top-clock-reset,clock_reset,$(LBIST_SEEDS)))

# Run watchdog against the hand-over limit after a core reset, one seed
$(eval $(call top_test,test-top-clock-watchdog,clock_watchdog,1))

