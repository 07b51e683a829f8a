# ============================================================================
# cam_unit.mk : TAP and pin router unit tests
# ============================================================================

TAP_BUILD := $(BUILD_DIR)/tap
TAP_TB    := $(TAP_BUILD)/obj/Vwjr_tap_tb
TAP_SEEDS := 1 2 3
TAP_RTL   := rtl/common/wjr_assert_off.sv \
             rtl/common/wjr_sync_bit.sv \
             $(shell grep -hv '^\s*//' rtl/tap.f | grep '\.sv')

PIN_BUILD := $(BUILD_DIR)/pin
PIN_TB    := $(PIN_BUILD)/obj/Vwjr_pin_tb
PIN_SEEDS := 1 2 3
PIN_RTL   := rtl/pkg/wjr_lbist_pkg.sv \
             rtl/pkg/wjr_lbist_regs_pkg.sv \
             rtl/common/wjr_assert_off.sv \
             $(shell grep -hv '^\s*//' rtl/pin.f | grep '\.sv')

IVERILOG ?= iverilog
VVP      ?= vvp

CAM_UNIT_VFLAGS := $(TB_CC_FLAGS) --assert --timescale 1ps/1ps -j 2 \
                   --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style

.PHONY: test-cam-tap test-cam-tap-lint test-cam-tap-x test-cam-pin test-cam-pin-lint
TEST_TARGETS += test-cam-tap test-cam-pin

# Each seed randomizes the initial state of every register
# $(call cam_unit_run,NAME,BINARY,BUILD,SEEDS)
define cam_unit_run
	@for seed in $(4); do \
	  log=$(3)/sim_$$seed.log; \
	  $(2) +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $$log || grep -q '%Error' $$log; then \
	    tail -n 30 $$log; echo "FAIL test-cam-$(1): seed $$seed"; exit 1; \
	  fi; \
	  grep '^PASS' $$log; \
	done; \
	echo "PASS test-cam-$(1): seeds $(4)"
endef

# ============================================================================
# TAP with register network and access unit
# ============================================================================
test-cam-tap: test-cam-tap-lint test-cam-tap-x $(TAP_TB)
	$(call cam_unit_run,tap,$(TAP_TB),$(TAP_BUILD),$(TAP_SEEDS))

# Four-state power-up in Icarus: TRST, TCK, TMS and TDI start unknown, and
# TRST is released after the core reset and, with +TRST_FIRST, before it. The
# concurrent assertions are left out, because Icarus does not take them.
TAP_POWERUP_ORDERS := core-first trst-first

test-cam-tap-x: $(TAP_RTL) dv/unit/tap/wjr_tap_powerup_tb.sv
	@mkdir -p $(TAP_BUILD)
	$(IVERILOG) -g2012 -DSYNTHESIS -s wjr_tap_powerup_tb -o $(TAP_BUILD)/powerup.vvp \
	  $(TAP_RTL) dv/unit/tap/wjr_tap_powerup_tb.sv > $(TAP_BUILD)/powerup_build.log 2>&1 \
	  || { tail -n 20 $(TAP_BUILD)/powerup_build.log; echo "FAIL test-cam-tap-x: build"; exit 1; }
	@for order in $(TAP_POWERUP_ORDERS); do \
	  for seed in $(TAP_SEEDS); do \
	    log=$(TAP_BUILD)/powerup_$${order}_$$seed.log; \
	    flag=; [ $$order = trst-first ] && flag=+TRST_FIRST; \
	    $(VVP) -n $(TAP_BUILD)/powerup.vvp $$flag +SEED=$$seed > $$log 2>&1; status=$$?; \
	    if [ $$status -ne 0 ] || ! grep -q '^PASS tap_powerup' $$log; then \
	      tail -n 20 $$log; echo "FAIL test-cam-tap-x: $$order, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done; \
	echo "PASS test-cam-tap-x: four-state power-up, $(TAP_POWERUP_ORDERS), seeds $(TAP_SEEDS)"

test-cam-tap-lint: $(TAP_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module wjr_tap $(TAP_RTL)
	$(SLANG) --top wjr_tap $(TAP_RTL)

$(TAP_TB): $(TAP_RTL) dv/unit/tap/wjr_tap_tb.sv rtl/tap.f mk/cam_unit.mk
	@mkdir -p $(TAP_BUILD)
	$(VERILATOR) $(CAM_UNIT_VFLAGS) --top-module wjr_tap_tb -Mdir $(TAP_BUILD)/obj \
	  $(TAP_RTL) dv/unit/tap/wjr_tap_tb.sv > $(TAP_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(TAP_BUILD)/build.log; exit 1; }
	+@$(call tb_make,$(TAP_BUILD)/obj,Vwjr_tap_tb,)

# ============================================================================
# Pin router
# ============================================================================
test-cam-pin: test-cam-pin-lint $(PIN_TB)
	$(call cam_unit_run,pin,$(PIN_TB),$(PIN_BUILD),$(PIN_SEEDS))

test-cam-pin-lint: $(PIN_RTL)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module wjr_pin_router $(PIN_RTL)
	$(SLANG) --top wjr_pin_router $(PIN_RTL)

$(PIN_TB): $(PIN_RTL) dv/unit/pin/wjr_pin_tb.sv rtl/pin.f mk/cam_unit.mk
	@mkdir -p $(PIN_BUILD)
	$(VERILATOR) $(CAM_UNIT_VFLAGS) --top-module wjr_pin_tb -Mdir $(PIN_BUILD)/obj \
	  $(PIN_RTL) dv/unit/pin/wjr_pin_tb.sv > $(PIN_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(PIN_BUILD)/build.log; exit 1; }
	+@$(call tb_make,$(PIN_BUILD)/obj,Vwjr_pin_tb,)
