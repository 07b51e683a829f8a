# ============================================================================
# config.mk : OpenROAD flow configuration of wjr_lbist_cam
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

export DESIGN_NAME     = wjr_lbist_cam
export DESIGN_NICKNAME = wjr_lbist_cam
export SDC_FILE        = $(WJR_ROOT)/syn/wjr_lbist_cam/constraint.sdc

# Sources of the build's file list, comment lines dropped
export VERILOG_FILES  := $(addprefix $(WJR_ROOT)/, \
                           $(shell grep -v '^[[:space:]]*//' $(WJR_ROOT)/rtl/wjr_lbist_cam.f))
