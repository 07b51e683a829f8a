# ============================================================================
# prims.mk : Shared primitive unit tests and FIFO proof
# ============================================================================

PRIMS_BUILD := $(BUILD_DIR)/prims
PRIMS_SEEDS ?= 1 2 3 4 5 6 7 8

PRIMS_SOURCES := $(shell grep -v '^//' rtl/common.f)

# Random initial state, assertions on
PRIMS_VFLAGS := $(TB_CC_FLAGS) --no-sched-zero-delay --assert --timescale 1ps/1ps \
                --x-assign unique --x-initial unique -O2

# FIFO configurations as depth x width: RAM storage and flop storage
FIFO_DC_CONFIGS ?= 128x64 4x8

.PHONY: test-fifo-dc test-clk-prims formal-fifo-dc
TEST_TARGETS   += test-fifo-dc test-clk-prims
FORMAL_TARGETS += formal-fifo-dc

# ============================================================================
# Dual-clock FIFO
# ============================================================================
FIFO_DC_TB := dv/unit/fifo_dc/wjr_fifo_dc_tb.sv

$(PRIMS_BUILD)/fifo_dc_%/sim: $(PRIMS_SOURCES) $(FIFO_DC_TB) mk/prims.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(PRIMS_VFLAGS) --top-module wjr_fifo_dc_tb \
	  -GDEPTH=$(word 1,$(subst x, ,$*)) -GWIDTH=$(word 2,$(subst x, ,$*)) \
	  -Mdir $(@D)/obj -o ../sim $(PRIMS_SOURCES) $(FIFO_DC_TB) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(call tb_make,$(@D)/obj,Vwjr_fifo_dc_tb,)

test-fifo-dc: $(foreach config,$(FIFO_DC_CONFIGS),$(PRIMS_BUILD)/fifo_dc_$(config)/sim)
	@for config in $(FIFO_DC_CONFIGS); do for seed in $(PRIMS_SEEDS); do \
	  log=$(PRIMS_BUILD)/fifo_dc_$$config/seed$$seed.log; \
	  $(PRIMS_BUILD)/fifo_dc_$$config/sim +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1 || { tail -n 20 $$log; exit 1; }; \
	  grep -q '^PASS fifo_dc' $$log || { tail -n 20 $$log; exit 1; }; \
	  grep '^PASS fifo_dc' $$log; \
	done; done

# ============================================================================
# Clock gate, clock mux and synchronizers
# ============================================================================
CLK_PRIMS_TB := dv/unit/clk_prims/wjr_clk_prims_tb.sv

$(PRIMS_BUILD)/clk_prims/sim: $(PRIMS_SOURCES) $(CLK_PRIMS_TB) mk/prims.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(PRIMS_VFLAGS) --top-module wjr_clk_prims_tb \
	  -Mdir $(@D)/obj -o ../sim $(PRIMS_SOURCES) $(CLK_PRIMS_TB) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(call tb_make,$(@D)/obj,Vwjr_clk_prims_tb,)

test-clk-prims: $(PRIMS_BUILD)/clk_prims/sim
	@for seed in $(PRIMS_SEEDS); do \
	  log=$(PRIMS_BUILD)/clk_prims/seed$$seed.log; \
	  $< +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	    || { tail -n 20 $$log; exit 1; }; \
	  grep -q '^PASS clk_prims' $$log || { tail -n 20 $$log; exit 1; }; \
	  grep -E '^(PASS|clk_|sync_|rst_)' $$log; \
	done

# ============================================================================
# FIFO ordering proof
# ============================================================================
FORMAL_FIFO_DC_TASKS ?= order flush cover

formal-fifo-dc:
	@mkdir -p $(BUILD_DIR)/formal
	cd formal/fifo_dc && TMPDIR=/tmp $(SBY) -f -j 3 --prefix ../../$(BUILD_DIR)/formal/fifo_dc \
	  fifo_dc.sby $(FORMAL_FIFO_DC_TASKS)
