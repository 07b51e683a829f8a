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
# The RTL is kept in Verible's format. The testbenches follow it loosely,
# because Verible joins covergroup bins onto one line.
FORMAT_SOURCES := $(shell find rtl -name '*.sv' 2>/dev/null | sort)

# ============================================================================
# Testbench builds
# ============================================================================
# A testbench model is written as many C++ files of moderate size, one
# compiler job each. Verilator would otherwise concatenate them into as many
# files as its -j, which serializes the compile again.
TB_SPLIT_FLAGS := --output-split 20000 --output-split-cfuncs 20000 --output-groups 0

# $(call tb_make,DIR,PREFIX,ARGS) compiles and links the model that
# Verilator wrote into DIR, to the binary named by its -o. It is a sub-make,
# so its files take the job slots of the calling make, and its output goes
# to DIR/build.log.
tb_make = $(MAKE) --no-print-directory -C $(1) -f $(2).mk $(tb_jobs) $(3) default \
          >> $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }

# A make started without -j has no job slots to share, and its sub-make
# then compiles two files at a time
tb_jobs = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j2)

# Unit testbenches are verilated with TB_CC_FLAGS instead of --binary and
# compiled with tb_make. Under --binary Verilator runs a make -j of its own
# outside the job slots and joins the model into as many files as that -j.
TB_CC_FLAGS := --cc --exe --main --timing $(TB_SPLIT_FLAGS)

# ============================================================================
# Simulation runs
# ============================================================================
TEST_JOBS ?= $(shell nproc)

# Testbench binaries built with coverage. Each of their runs writes its own
# coverage data file beside its log, and make coverage merges them.
COVERAGE_BINS :=

# $(call sim_test,TARGET,BINARY,TEST,SEEDS,PLUSARGS)
# Defines TARGET, which runs the simulation BINARY once per seed with
# +TEST=TEST, every seed as its own job so that make -j runs them side by
# side. A run passes only with its "PASS TEST" line and no failed assertion,
# and the target fails when any seed failed or left no log. The binary and
# seeds of every target are kept in SIM_BINARY_TARGET and SIM_SEEDS_TARGET,
# so that make coverage finds the runs of the top-level testbenches.
define sim_test
SIM_BINARY_$(1) := $(2)
SIM_SEEDS_$(1)  := $(4)
.PHONY: $(1) $(foreach seed,$(4),$(1)/seed$(seed))
$(1): $(foreach seed,$(4),$(1)/seed$(seed))
	@failed=""; for seed in $(4); do \
	  test "$$$$(cat $(BUILD_DIR)/runs/$(1)_seed$$$$seed.status 2>/dev/null)" = 0 \
	    || failed="$$$$failed $$$$seed"; \
	done; \
	if [ -n "$$$$failed" ]; then echo "FAIL $(1): seeds$$$$failed"; exit 1; fi; \
	echo "PASS $(1): seeds $(4)"
$(foreach seed,$(4),$(eval $(call sim_seed,$(1),$(2),$(3),$(seed),$(5))))
endef

# With SIM_REUSE set, a run keeps the result it left when that is newer than
# its inputs and every make file, and a passing run of a coverage binary also
# needs its data file. SIM_CLEAN_TARGET_seedSEED lists files that a run writes
# besides its log, removed before it starts. The time file holds the wall,
# user and system seconds of the run.
define sim_seed
$(1)/seed$(4): $(2)
	@mkdir -p $(BUILD_DIR)/runs; run=$(BUILD_DIR)/runs/$(1)_seed$(4); log=$$$$run.log; \
	if [ -n "$$(SIM_REUSE)" ] && [ -s $$$$run.status ]; then \
	  current=1; for input in $$^ $$(MAKEFILE_LIST); do [ $$$$input -nt $$$$run.status ] && current=""; done; \
	  $(if $(filter $(2),$(COVERAGE_BINS)),grep -qx 0 $$$$run.status && [ ! -s $$$$run.dat ] && current="";) \
	  [ -n "$$$$current" ] && exit 0; \
	fi; \
	rm -f $$$$run.status $$$$run.dat $$(SIM_CLEAN_$(1)_seed$(4)); \
	TIMEFORMAT="%0R $(1)/seed$(4) %1U %1S"; \
	{ time $(2) +TEST=$(3) +SEED=$(4) +verilator+seed+$(4) +verilator+rand+reset+2 \
	  +verilator+error+limit+1000 $(5) \
	  $(if $(filter $(2),$(COVERAGE_BINS)),+verilator+coverage+file+$$$$run.dat) > $$$$log 2>&1; } \
	  2> $$$$run.time; code=$$$$?; \
	asserts=$$$$(grep -c -E '%Error' $$$$log); \
	if grep -q '^PASS $(3):' $$$$log && [ $$$$asserts -eq 0 ] && [ $$$$code -eq 0 ]; then \
	  grep '^PASS $(3):' $$$$log | sed "s/^PASS $(3):/PASS $(3) seed $(4):/"; \
	  echo 0 > $$$$run.status; \
	else \
	  grep -E '^(FAIL|ERROR)' $$$$log | head -8; grep -m 3 -E '%Error' $$$$log; \
	  echo "FAIL $(3) seed $(4): $$$$asserts assertion errors, exit $$$$code, see $$$$log"; \
	  echo 1 > $$$$run.status; \
	fi
endef
