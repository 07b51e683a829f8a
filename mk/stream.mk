# ============================================================================
# stream.mk : Stream port unit test
# ============================================================================

STREAM_BUILD := $(BUILD_DIR)/stream
STREAM_DIVS  ?= 2 8
STREAM_SEEDS ?= 1 2
STREAM_TB    := dv/unit/stream/wjr_stream_tb_pkg.sv dv/unit/stream/wjr_stream_port_tb.sv

STREAM_SOURCES := rtl/pkg/wjr_lbist_pkg.sv \
                  $(shell grep -v '^//' rtl/common.f) \
                  $(shell grep -v '^//' rtl/stream.f)

# Random initial state, assertions on
STREAM_VFLAGS := --binary --timing --no-sched-zero-delay --assert --timescale 1ps/1ps \
                 --x-assign unique --x-initial unique -O2 --build-jobs 4

# Shipped sizes and the reduced layout sizes
STREAM_DEFINES_full    :=
STREAM_DEFINES_reduced := +define+WJR_NUM_PARTITIONS=2 +define+WJR_NUM_CHAINS=128 \
                          +define+WJR_MAX_CHAIN_LEN=128

.PHONY: test-stream
TEST_TARGETS += test-stream

$(STREAM_BUILD)/%/sim: $(STREAM_SOURCES) $(STREAM_TB) mk/stream.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(STREAM_VFLAGS) $(STREAM_DEFINES_$*) --top-module wjr_stream_port_tb \
	  -Mdir $(@D)/obj -o ../sim $(STREAM_SOURCES) $(STREAM_TB) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# Every run must exit cleanly and print PASS
test-stream: $(STREAM_BUILD)/full/sim $(STREAM_BUILD)/reduced/sim
	@for size in full reduced; do for div in $(STREAM_DIVS); do for seed in $(STREAM_SEEDS); do \
	  log=$(STREAM_BUILD)/$$size/div$${div}_seed$$seed.log; \
	  $(STREAM_BUILD)/$$size/sim +div=$$div +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1 || { tail -n 20 $$log; exit 1; }; \
	  grep -q '^PASS wjr_stream_port_tb' $$log || { tail -n 20 $$log; exit 1; }; \
	  echo "$$size: $$(grep -A3 '^PASS wjr_stream_port_tb' $$log)"; \
	done; done; done
