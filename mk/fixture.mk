# ============================================================================
# fixture.mk : Fixture core unit test
# ============================================================================

FIXTURE_BUILD := $(BUILD_DIR)/fixture
FIXTURE_SEEDS ?= 1 2
FIXTURE_BIN   := $(FIXTURE_BUILD)/obj/Vwjr_fixture_tb
FIXTURE_RTL   := $(shell grep -hv '^\s*//' rtl/wjr_fixture_core.f | grep '\.sv')
FIXTURE_TB    := dv/unit/fixture/wjr_fixture_tb.sv

FIXTURE_VFLAGS := $(TB_CC_FLAGS) --assert --timescale 1ns/1ps -j 2 \
                  --x-assign unique --x-initial unique -O2 \
                  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD
FIXTURE_MAKE_ARGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

TEST_TARGETS += test-fixture

$(FIXTURE_BIN): $(FIXTURE_RTL) $(FIXTURE_TB) rtl/wjr_fixture_core.f mk/fixture.mk
	@mkdir -p $(FIXTURE_BUILD)
	$(VERILATOR) $(FIXTURE_VFLAGS) --top-module wjr_fixture_tb -Mdir $(FIXTURE_BUILD)/obj \
	  $(FIXTURE_RTL) $(FIXTURE_TB) > $(FIXTURE_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(FIXTURE_BUILD)/build.log; exit 1; }
	+@$(call tb_make,$(FIXTURE_BUILD)/obj,Vwjr_fixture_tb,$(FIXTURE_MAKE_ARGS))

# Each seed starts from its own random state of every register
$(eval $(call sim_test,test-fixture,$(FIXTURE_BIN),wjr_fixture_tb,$(FIXTURE_SEEDS),))
