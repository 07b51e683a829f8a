# ============================================================================
# lint_tb.mk : Verilator lint of the testbench sources
# ============================================================================

# The testbench builds pass -Wno-lint, so their code is linted here on its own
# with -Wall. The RTL inside each testbench keeps the waivers of its own lint,
# and the testbench waivers are listed in TB_LINT_WAIVERS with their reasons.
TB_LINT_WAIVERS := dv/lint_waivers.vlt
TB_LINT_FLAGS   := --lint-only -Wall --timing --assert --timescale 1ps/1ps \
                   $(LINT_WAIVERS) $(TB_LINT_WAIVERS)

# $(call tb_lint,NAME,TOP,ARGUMENTS) defines lint-tb-NAME, which lints the
# testbench TOP. ARGUMENTS is expanded when the target runs, so it may name
# the variables of the test files that are read after this one.
define tb_lint
.PHONY: lint-tb-$(1)
lint-tb-$(1):
	@mkdir -p $(BUILD_DIR)/lint; log=$(BUILD_DIR)/lint/tb_$(1).verilator.log; \
	if $(VERILATOR) $(TB_LINT_FLAGS) --top-module $(2) $(3) > $$$$log 2>&1; then \
	  echo "PASS lint-tb-$(1)"; \
	else \
	  cat $$$$log; echo "FAIL lint-tb-$(1): $(2)"; exit 1; \
	fi
endef

# Testbenches that make lint checks, longest first
LINT_TB_TARGETS := lint-tb-cc lint-tb-cam lint-tb-clk lint-tb-decomp lint-tb-misr \
                   lint-tb-slice lint-tb-ctrl lint-tb-stream lint-tb-seq lint-tb-sig \
                   lint-tb-collect lint-tb-tap lint-tb-model lint-tb-pin lint-tb-fixture \
                   lint-tb-selftest lint-tb-clk_prims lint-tb-fifo_dc

# ============================================================================
# Top-level testbenches
# ============================================================================
# Each is linted with the cover modules that make coverage binds into it
$(eval $(call tb_lint,cc,wjr_lbist_cc_tb,-Idv/tests -Idv/model -Idv/coverage -f $$(TOP_RTL_F) \
  $$(TOP_FIXTURE_SRC) $$(TOP_TB_MODELS) $$(TOP_MODEL) dv/tb/wjr_lbist_cc_tb.sv \
  $$(filter-out $$(COVERAGE_CAM_ONLY),$$(COVERAGE_POINTS))))

$(eval $(call tb_lint,cam,wjr_lbist_cam_tb,-Idv/tests -Idv/model -Idv/coverage -f $$(CAM_RTL_F) \
  $$(CAM_TB_MODELS) $$(CAM_MODEL) dv/tb/wjr_lbist_cam_tb.sv \
  $$(filter-out $$(COVERAGE_CC_ONLY),$$(COVERAGE_POINTS))))

$(eval $(call tb_lint,selftest,wjr_tb_selftest,rtl/pkg/wjr_lbist_pkg.sv $$(TOP_TB_MODELS) \
  dv/tb/wjr_tb_selftest.sv))

# ============================================================================
# Unit testbenches
# ============================================================================
# Each is linted with the sources and defines of its own build. The clock
# controller and control tests are linted in the camera variant, which
# holds the code of the central-compute variant as well.
$(eval $(call tb_lint,clk,wjr_clk_ctrl_tb,-GTESTER=1 $$(CLK_RTL) $$(CLK_TB)))
$(eval $(call tb_lint,clk_prims,wjr_clk_prims_tb,$$(PRIMS_SOURCES) $$(CLK_PRIMS_TB)))
$(eval $(call tb_lint,fifo_dc,wjr_fifo_dc_tb,$$(PRIMS_SOURCES) $$(FIFO_DC_TB)))
$(eval $(call tb_lint,ctrl,wjr_ctrl_tb,-DWJR_CAMERA $$(CTRL_PKG) -f rtl/common.f -f rtl/ctrl.f $$(CTRL_TB)))
$(eval $(call tb_lint,decomp,wjr_decomp_tb,$$(MODEL_SLICE) dv/model/wjr_ref_pkg.sv dv/unit/decomp/wjr_decomp_tb.sv))
$(eval $(call tb_lint,misr,wjr_misr_tb,$$(MODEL_SLICE) dv/model/wjr_ref_pkg.sv dv/unit/misr/wjr_misr_tb.sv))
$(eval $(call tb_lint,model,wjr_ref_selftest,$$(MODEL_PKGS) dv/model/wjr_ref_selftest.sv))
$(eval $(call tb_lint,fixture,wjr_fixture_tb,$$(FIXTURE_RTL) $$(FIXTURE_TB)))
$(eval $(call tb_lint,pin,wjr_pin_tb,$$(PIN_RTL) dv/unit/pin/wjr_pin_tb.sv))
$(eval $(call tb_lint,seq,wjr_seq_tb,$$(SEQ_RTL) dv/unit/seq/wjr_seq_tb.sv))
$(eval $(call tb_lint,sig,wjr_sig_tb,$$(SIG_RTL) $$(SIG_TB)))
$(eval $(call tb_lint,collect,wjr_fail_collect_tb,$$(COLLECT_RTL) $$(COLLECT_TB)))
$(eval $(call tb_lint,slice,wjr_slice_tb,$$(SLICE_RTL) $$(SLICE_TB)))
$(eval $(call tb_lint,stream,wjr_stream_port_tb,$$(STREAM_SOURCES) $$(STREAM_TB)))
$(eval $(call tb_lint,tap,wjr_tap_tb,$$(TAP_RTL) dv/unit/tap/wjr_tap_tb.sv))
