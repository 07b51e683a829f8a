# ============================================================================
# top_cam.mk : Camera build testbench and tests
# ============================================================================

CAM_BUILD  := $(BUILD_DIR)/cam
CAM_RTL_F  ?= rtl/wjr_lbist_cam.f
CAM_SEEDS  ?= 1 2
CAM_PYTHON ?= python3

# Warnings of the testbench code itself are not lint findings, the lint
# target checks the RTL. The model is built in pieces as in top.mk.
CAM_VFLAGS := --cc --exe --main --timing --assert --timescale 1ps/1ps \
              --x-assign unique --x-initial unique -O2 -j 2 $(TB_SPLIT_FLAGS) \
              -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-ZERODLY \
              -Wno-TIMESCALEMOD -Wno-INITIALDLY

# Variables of the generated Makefile and sources read after the testbench
CAM_MAKE_ARGS :=
CAM_EXTRA_SRC :=

CAM_TB_MODELS := dv/tb/wjr_tb_pkg.sv \
                 dv/tb/wjr_tb_clk_src.sv \
                 dv/tb/wjr_tb_safety_mgr.sv \
                 dv/tb/wjr_tb_apb_master.sv \
                 dv/tb/wjr_tb_partition.sv \
                 dv/tb/wjr_tb_clk_mon.sv \
                 dv/tb/wjr_tb_x_mon.sv \
                 dv/tb/wjr_tb_tap_host.sv \
                 dv/tb/wjr_tb_tester.sv \
                 dv/tb/wjr_tb_irq_mon.sv

CAM_MODEL   := dv/model/wjr_ref_pkg.sv dv/tb/wjr_tb_predict_pkg.sv
CAM_TESTS   := $(wildcard dv/tests/wjr_test_cam_*.svh) dv/tests/wjr_tests_cam.svh \
               dv/tests/wjr_test_dispatch.svh dv/tests/wjr_test_weight_regs_lib.svh \
               dv/tests/wjr_test_irq_latency.svh dv/tests/wjr_irq_probe.svh
CAM_RTL_SRC := $(shell grep -hv '^\s*//' $(CAM_RTL_F) 2>/dev/null | grep '\.sv')
CAM_BINARY  := $(CAM_BUILD)/tb/Vwjr_lbist_cam_tb

# $(call cam_test,TARGET,TEST[,PLUSARGS]) runs TEST of the camera testbench
# on every seed, in make test and in make coverage. A test that still fails
# on the camera RTL is also added to TEST_KNOWN_ISSUES, as the README lists
# it.
define cam_test
$(eval $(call sim_test,$(1),$(CAM_BINARY),$(2),$(CAM_SEEDS),$(3)))
TEST_TARGETS += $(1)
CAM_TARGETS  += $(1)
endef

CAM_TARGETS :=

.PHONY: test-cam

# ============================================================================
# Testbench
# ============================================================================
# The camera tests need the camera top. Without its file list they are not
# run, and the target that says so is a known issue rather than a failure of
# every other test.
ifeq ($(wildcard $(CAM_RTL_F)),)

TEST_KNOWN_ISSUES += test-cam

test-cam:
	@echo "FAIL test-cam: $(CAM_RTL_F) does not exist, the camera tests were not run"; exit 1

else

TEST_BUILDS   += $(CAM_BINARY)
COVERAGE_BINS += $(CAM_BINARY)

$(CAM_BINARY): $(CAM_RTL_F) $(CAM_RTL_SRC) $(CAM_MODEL) $(CAM_TB_MODELS) \
               dv/tb/wjr_lbist_cam_tb.sv $(CAM_TESTS) $(COVERAGE_DEPS)
	@mkdir -p $(CAM_BUILD)/tb
	$(VERILATOR) $(CAM_VFLAGS) $(COVERAGE_VFLAGS) --top-module wjr_lbist_cam_tb -Mdir $(CAM_BUILD)/tb \
	  -o Vwjr_lbist_cam_tb -Idv/tests -Idv/model -f $(CAM_RTL_F) $(CAM_TB_MODELS) $(CAM_MODEL) \
	  dv/tb/wjr_lbist_cam_tb.sv $(CAM_EXTRA_SRC) $(COVERAGE_CAM_SRC) > $(CAM_BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(CAM_BUILD)/tb/build.log; exit 1; }
	+@$(call tb_make,$(CAM_BUILD)/tb,Vwjr_lbist_cam_tb,$(COVERAGE_MAKE_ARGS) $(CAM_MAKE_ARGS))

# ============================================================================
# Tests
# ============================================================================
# Shared cube set, encoded for 8, 4 and 2 channels, drawn per seed
CAM_PATTERNS     := $(CAM_BUILD)/patterns
CAM_PATTERN_ARGS := --lengths 32,29,32,24,31,32,20,27 --chains 512 --patterns 4 --ragged 3

$(CAM_PATTERNS)/seed%/patterns_c8.txt: dv/py/encode.py
	@mkdir -p $(@D)
	$(CAM_PYTHON) dv/py/encode.py patterns $(CAM_PATTERN_ARGS) --seed $* --out $(@D) \
	  > $(@D)/encode.log 2>&1 || { tail -20 $(@D)/encode.log; exit 1; }

CAM_RUN := +PATTERN_ROOT=$(CAM_PATTERNS)

$(foreach seed,$(CAM_SEEDS),$(eval \
  $(foreach test,cubes8 cubes4 cubes2 tap-reset tester-clock core-reset capture-miss pin-map,\
    test-cam-$(test)/seed$(seed)): $(CAM_PATTERNS)/seed$(seed)/patterns_c8.txt))

$(eval $(call cam_test,test-cam-cubes8,cam_cubes8,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-cubes4,cam_cubes4,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-cubes2,cam_cubes2,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-regs,cam_regs))
$(eval $(call cam_test,test-cam-windows,cam_windows))
$(eval $(call cam_test,test-cam-tap-reset,cam_tap_reset,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-trst-powerup,cam_trst_powerup))
$(eval $(call cam_test,test-cam-tester-clock,cam_tester_clock,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-core-reset,cam_core_reset,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-capture-miss,cam_capture_miss,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-pin-map,cam_pin_map,$(CAM_RUN)))
$(eval $(call cam_test,test-cam-lbist,cam_lbist))
$(eval $(call cam_test,test-cam-tap-states,cam_tap_states))
$(eval $(call cam_test,test-cam-clock-race,cam_clock_race))
$(eval $(call cam_test,test-cam-clock-reset,cam_clock_reset))
$(eval $(call cam_test,test-cam-network-reset,cam_network_reset))

# TAP reset from each state group in mid-session
$(eval $(call cam_test,test-cam-tap-groups,cam_tap_groups,$(CAM_RUN)))
$(foreach seed,$(CAM_SEEDS),$(eval test-cam-tap-groups/seed$(seed): $(CAM_PATTERNS)/seed$(seed)/patterns_c8.txt))

# TAP reset and tester-clock loss at every phase of a session
$(eval $(call cam_test,test-cam-abort-phases,cam_abort_phases,$(CAM_RUN)))
$(foreach seed,$(CAM_SEEDS),$(eval test-cam-abort-phases/seed$(seed): $(CAM_PATTERNS)/seed$(seed)/patterns_c8.txt))

# Capture misses and tester-clock loss in each capture phase, and stopped
# capture clocks in LBIST runs
$(eval $(call cam_test,test-cam-capture-phases,cam_capture_phases,$(CAM_RUN)))
$(foreach seed,$(CAM_SEEDS),$(eval test-cam-capture-phases/seed$(seed): $(CAM_PATTERNS)/seed$(seed)/patterns_c8.txt))
$(eval $(call cam_test,test-cam-capture-clock,cam_capture_clock))

# Weights through the TAP, then a run with weighted and plain phases
$(eval $(call cam_test,test-cam-weight,cam_weight))

# CTRL bit 2 reserved and CMP_STATUS outside the map
$(eval $(call cam_test,test-cam-compare-regs,cam_compare_regs))

# TAP register access in flight at a core reset, and abort causes in the
# three core cycles of the pin-map check after an incomplete session
$(eval $(call cam_test,test-cam-access-reset,cam_access_reset))
$(eval $(call cam_test,test-cam-check-abort,cam_check_abort))

# TAP register access with the core reset in its last TCK cycles
$(eval $(call cam_test,test-cam-access-late-reset,cam_access_late_reset))

# o_irq one core cycle after the access edge of every write that moves it
$(eval $(call cam_test,test-cam-irq-latency,cam_irq_latency))

test-cam: $(CAM_TARGETS)

endif
