# ============================================================================
# config.mk : OpenROAD flow configuration of one layout unit
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../asap7.mk

# ============================================================================
# Units of the reduced build
# ============================================================================
# The reduced build has two partitions of 128 chains. Each unit module is laid
# out as its own top with the package sizes of that build.
WJR_PNR_UNIT ?= regfile

WJR_PNR_TOP_slice    = wjr_partition_slice
WJR_PNR_TOP_stream   = wjr_stream_port
WJR_PNR_TOP_seq      = wjr_seq
WJR_PNR_TOP_clk      = wjr_clk_ctrl
WJR_PNR_TOP_clkcam   = wjr_clk_ctrl
WJR_PNR_TOP_regfile  = wjr_regfile
WJR_PNR_TOP_ctrl     = wjr_lbist_ctrl
WJR_PNR_TOP_sig      = wjr_sig
WJR_PNR_TOP_collect  = wjr_fail_collect
WJR_PNR_TOP_log      = wjr_fail_log
WJR_PNR_TOP_tap      = wjr_tap
WJR_PNR_TOP_pin      = wjr_pin_router

# Parts of the signature unit, laid out one by one from the same files
WJR_PNR_TOP_sigwalk  = wjr_ckpt_walk
WJR_PNR_TOP_sigwrite = wjr_snap_write
WJR_PNR_TOP_sigread  = wjr_snap_read
WJR_PNR_TOP_sigram   = wjr_ram_1r1w

WJR_PNR_PARAMS_slice  = NUM_CHAINS 128
WJR_PNR_PARAMS_clkcam = TESTER_CLOCK 1
# Global snapshot RAM of the reduced build, 85 bits by 32 slots in flops
WJR_PNR_PARAMS_sigram = WIDTH 85 DEPTH 32

ifeq ($(WJR_PNR_TOP_$(WJR_PNR_UNIT)),)
  $(error WJR_PNR_UNIT '$(WJR_PNR_UNIT)' is not a layout unit)
endif

export WJR_PNR_UNIT
export DESIGN_NAME        = $(WJR_PNR_TOP_$(WJR_PNR_UNIT))
export DESIGN_NICKNAME    = $(WJR_PNR_UNIT)
export SDC_FILE           = $(WJR_ROOT)/syn/pnr/constraint.sdc
export VERILOG_TOP_PARAMS = $(WJR_PNR_PARAMS_$(WJR_PNR_UNIT))
export VERILOG_DEFINES    = -D WJR_ASAP7 -D WJR_NUM_PARTITIONS=2 -D WJR_NUM_CHAINS=128

# Sources of the build that holds the unit, comment lines dropped
WJR_PNR_BUILD            = $(if $(filter tap pin clkcam,$(WJR_PNR_UNIT)),wjr_lbist_cam,wjr_lbist_cc)
export VERILOG_FILES     := $(addprefix $(WJR_ROOT)/, \
                              $(shell grep -v '^[[:space:]]*//' $(WJR_ROOT)/rtl/$(WJR_PNR_BUILD).f))

# ============================================================================
# Floorplan, placement and repair
# ============================================================================
# The register file drives the whole configuration out of its ports and the
# session control takes all of it in, so their dies are sized by the pin
# count rather than by their cells. The fail log macro is 33.6 um tall, more
# than the side of the die that 40% gives the fail log.
WJR_PNR_UTIL_regfile = 26
WJR_PNR_UTIL_ctrl    = 2
WJR_PNR_UTIL_log     = 25

export CORE_UTILIZATION       ?= $(or $(WJR_PNR_UTIL_$(WJR_PNR_UNIT)),40)
export PLACE_DENSITY_LB_ADDON ?= 0.20
export SETUP_SLACK_MARGIN     ?= 20
export HOLD_SLACK_MARGIN      ?= 20

# ============================================================================
# Clock tree
# ============================================================================
# Both pin router clocks enter on its one clock port. Clock tree synthesis
# refuses two clocks on one net, so it is given that net by name instead of
# finding it from the clocks.
WJR_PNR_CTS_ARGS_pin    = -clk_nets i_clk

# The gates of the clock controller drive its partition clock ports, and
# no register of the unit sits behind them. With insertion delay counted,
# clock tree synthesis put about 400 ps of delay buffers ahead of the OCC
# shift gates of clkcam, and their enables then needed more hold buffers
# than the repair may insert. Both variants have the same gates.
WJR_PNR_CTS_ARGS_clk    = -no_insertion_delay
WJR_PNR_CTS_ARGS_clkcam = -no_insertion_delay

# The partition gate enables of clkcam need more hold buffers than the
# flow's repair after clock tree synthesis may insert in a unit this small,
# so that unit repairs in its own step with a higher cap
ifeq ($(WJR_PNR_UNIT),clkcam)
  export SKIP_CTS_REPAIR_TIMING = 1
  export POST_CTS_TCL           = $(WJR_ROOT)/syn/pnr/cts_repair.tcl
endif

ifneq ($(WJR_PNR_CTS_ARGS_$(WJR_PNR_UNIT)),)
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                    $(WJR_PNR_CTS_ARGS_$(WJR_PNR_UNIT))
endif
