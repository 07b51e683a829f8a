# ============================================================================
# asap7.mk : OpenROAD flow settings shared by both builds
# ============================================================================

# Repository root, found from this file so that no machine path is named
ifndef WJR_ROOT
  WJR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif

export PLATFORM           = asap7
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Synthesis
# ============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export VERILOG_DEFINES    = -D WJR_ASAP7
export SYNTH_HIERARCHICAL = 0

# Core clock period (ps) for the mapper
export ABC_CLOCK_PERIOD_IN_PS = 2083

# ============================================================================
# Macros
# ============================================================================
# Every 128 x 64 RAM of the RAM wrapper is a platform register file
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
