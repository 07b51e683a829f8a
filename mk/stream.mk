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
STREAM_VFLAGS := $(TB_CC_FLAGS) --no-sched-zero-delay --assert --timescale 1ps/1ps \
                 --x-assign unique --x-initial unique -O2

# Shipped sizes and the reduced layout sizes
STREAM_DEFINES_full    :=
STREAM_DEFINES_reduced := +define+WJR_NUM_PARTITIONS=2 +define+WJR_NUM_CHAINS=128 \
                          +define+WJR_MAX_CHAIN_LEN=128

.PHONY: test-stream test-stream-x
TEST_TARGETS += test-stream

$(STREAM_BUILD)/%/sim: $(STREAM_SOURCES) $(STREAM_TB) mk/stream.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(STREAM_VFLAGS) $(STREAM_DEFINES_$*) --top-module wjr_stream_port_tb \
	  -Mdir $(@D)/obj -o ../sim $(STREAM_SOURCES) $(STREAM_TB) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	+@$(call tb_make,$(@D)/obj,Vwjr_stream_port_tb,)

# Every run must exit cleanly and print PASS
test-stream: test-stream-x $(STREAM_BUILD)/full/sim $(STREAM_BUILD)/reduced/sim
	@for size in full reduced; do for div in $(STREAM_DIVS); do for seed in $(STREAM_SEEDS); do \
	  log=$(STREAM_BUILD)/$$size/div$${div}_seed$$seed.log; \
	  $(STREAM_BUILD)/$$size/sim +div=$$div +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1 || { tail -n 20 $$log; exit 1; }; \
	  grep -q '^PASS wjr_stream_port_tb' $$log || { tail -n 20 $$log; exit 1; }; \
	  echo "$$size: $$(grep -A3 '^PASS wjr_stream_port_tb' $$log)"; \
	done; done; done

# ============================================================================
# Four-state ingress parser
# ============================================================================
# Icarus runs the parser as Yosys elaborates it for synthesis. Only proc runs,
# so an unknown value that the elaboration leaves, for example the read of a
# bit outside a vector, stays unknown in the simulation instead of being
# folded to a constant as Verilator does.
IVERILOG ?= iverilog
VVP      ?= vvp

STREAM_X_BUILD   := $(STREAM_BUILD)/x
STREAM_X_SOURCES := rtl/pkg/wjr_lbist_pkg.sv rtl/stream/wjr_stream_pkg.sv \
                    rtl/stream/wjr_stream_ingress.sv
STREAM_X_TB      := dv/unit/stream/wjr_stream_ingress_x_tb.sv

$(STREAM_X_BUILD)/ingress.v: $(STREAM_X_SOURCES) mk/stream.mk
	@mkdir -p $(@D)
	TMPDIR=/tmp $(YOSYS) -q -l $(@D)/yosys.log \
	  -p "read_slang $(STREAM_X_SOURCES) --top wjr_stream_ingress; proc; bwmuxmap; \
	      write_verilog -noattr $@" > /dev/null 2>&1 \
	  || { tail -n 20 $(@D)/yosys.log; echo "FAIL test-stream-x: elaboration"; exit 1; }

$(STREAM_X_BUILD)/sim.vvp: $(STREAM_X_BUILD)/ingress.v $(STREAM_X_TB)
	$(IVERILOG) -g2012 -s wjr_stream_ingress_x_tb -o $@ $^ > $(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; echo "FAIL test-stream-x: build"; exit 1; }

test-stream-x: $(STREAM_X_BUILD)/sim.vvp
	@for seed in $(STREAM_SEEDS); do \
	  log=$(STREAM_X_BUILD)/seed$$seed.log; \
	  $(VVP) -n $< +SEED=$$seed > $$log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS stream_ingress_x' $$log; then \
	    grep -m 5 -E '^(ERROR|FAIL)' $$log; echo "FAIL test-stream-x: seed $$seed"; exit 1; \
	  fi; \
	  grep '^PASS' $$log; \
	done
