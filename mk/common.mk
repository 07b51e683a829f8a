# ============================================================================
# common.mk : Tools, build folder and shipped builds
# ============================================================================

BUILD_DIR      := build

VERILATOR      ?= verilator
SLANG          ?= slang
YOSYS          ?= yosys
SBY            ?= sby
VERIBLE_FORMAT ?= verible-verilog-format

# ============================================================================
# Builds
# ============================================================================
# A file list is a build when its first line names its tops, for example
# "// top: wjr_lbist_cc". Lists without that line are unit fragments.
BUILDS     ?= $(shell grep -l '^//[[:space:]]*top:' rtl/*.f 2>/dev/null)
build_tops  = $(shell sed -n '1s@^//[[:space:]]*top:@@p' $(1))
BUILD_JOBS := $(foreach list,$(BUILDS),$(foreach top,$(call build_tops,$(list)),$(list):$(top)))

LINT_WAIVERS := syn/lint_waivers.vlt
SLANG_FLAGS  := -Werror --error-limit 50

# ============================================================================
# Formal
# ============================================================================
FORMAL_TARGETS :=

# ============================================================================
# Formatting
# ============================================================================
FORMAT_SOURCES := $(shell find rtl dv formal -name '*.sv' 2>/dev/null | sort)
