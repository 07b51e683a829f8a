# ============================================================================
# ctrl.mk : Register file and session control unit test
# ============================================================================

TEST_TARGETS += test-ctrl

CTRL_BUILD    := $(BUILD_DIR)/ctrl
CTRL_PKG      := rtl/pkg/wjr_lbist_pkg.sv rtl/pkg/wjr_lbist_regs_pkg.sv
CTRL_TB       := dv/unit/ctrl/wjr_ctrl_tb_clk.sv dv/unit/ctrl/wjr_ctrl_tb_seq.sv \
                 dv/unit/ctrl/wjr_ctrl_tb_stream.sv dv/unit/ctrl/wjr_ctrl_tb_sm.sv \
                 dv/unit/ctrl/wjr_ctrl_tb.sv
CTRL_DEPS     := $(CTRL_PKG) rtl/common.f rtl/ctrl.f $(CTRL_TB) \
                 $(shell grep -hv '^//' rtl/common.f rtl/ctrl.f)
CTRL_SEED     := 11
CTRL_VFLAGS   := $(TB_CC_FLAGS) --assert -j 2 --top-module wjr_ctrl_tb \
                 --x-assign unique --x-initial unique \
                 -Wno-lint -Wno-style -Wno-TIMESCALEMOD
CTRL_RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(CTRL_SEED)

.PHONY: test-ctrl

$(CTRL_BUILD)/cc/Vwjr_ctrl_tb: $(CTRL_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTRL_VFLAGS) --Mdir $(@D) -o Vwjr_ctrl_tb \
	  $(CTRL_PKG) -f rtl/common.f -f rtl/ctrl.f $(CTRL_TB) > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)
	+@$(call tb_make,$(@D),Vwjr_ctrl_tb,)

$(CTRL_BUILD)/camera/Vwjr_ctrl_tb: $(CTRL_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTRL_VFLAGS) -DWJR_CAMERA --Mdir $(@D) -o Vwjr_ctrl_tb \
	  $(CTRL_PKG) -f rtl/common.f -f rtl/ctrl.f $(CTRL_TB) > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)
	+@$(call tb_make,$(@D),Vwjr_ctrl_tb,)

# The reduced build lacks partitions and chain groups, which the weight table
# must read as zero
$(CTRL_BUILD)/reduced/Vwjr_ctrl_tb: $(CTRL_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTRL_VFLAGS) -DWJR_NUM_PARTITIONS=2 -DWJR_NUM_CHAINS=128 --Mdir $(@D) \
	  -o Vwjr_ctrl_tb $(CTRL_PKG) -f rtl/common.f -f rtl/ctrl.f $(CTRL_TB) > $(@D)/build.log 2>&1 \
	  || (tail -40 $(@D)/build.log; exit 1)
	+@$(call tb_make,$(@D),Vwjr_ctrl_tb,)

# Every build must run to the end and print PASS
test-ctrl: $(CTRL_BUILD)/cc/Vwjr_ctrl_tb $(CTRL_BUILD)/camera/Vwjr_ctrl_tb \
           $(CTRL_BUILD)/reduced/Vwjr_ctrl_tb
	@for build in cc camera reduced; do \
	  $(CTRL_BUILD)/$$build/Vwjr_ctrl_tb $(CTRL_RUNFLAGS) > $(CTRL_BUILD)/$$build/run.log 2>&1; \
	  status=$$?; \
	  grep -E '^(PASS|FAIL)|FAIL \(|Assertion|%Error' $(CTRL_BUILD)/$$build/run.log | head -40; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(CTRL_BUILD)/$$build/run.log; then \
	    echo "test-ctrl: $$build build failed, see $(CTRL_BUILD)/$$build/run.log"; exit 1; \
	  fi; \
	done
