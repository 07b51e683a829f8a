# ============================================================================
# pnr.mk : Layout of the reduced build, unit by unit
# ============================================================================

# The reduced build is laid out one unit at a time from one configuration
# and one SDC, biggest unit first. Each unit gets its own work folder.
PNR_UNITS  := regfile sig stream collect seq slice ctrl log clk clkcam pin tap
PNR_SIG_PARTS := sigread sigwrite sigwalk sigram
PNR_DIR    := $(BUILD_DIR)/pnr
PNR_CORES  ?= 3
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk

.PHONY: pnr pnr-sig-parts $(addprefix pnr-,$(PNR_UNITS) $(PNR_SIG_PARTS))

# Every unit runs even when one fails, and the check covers them all
pnr:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)); \
	python3 syn/pnr/check.py $(PNR_DIR) $(PNR_UNITS)

# The signature unit's parts, each as its own top, for the case in which the
# whole unit does not route
pnr-sig-parts:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_SIG_PARTS)); \
	python3 syn/pnr/check.py $(PNR_DIR) $(PNR_SIG_PARTS)

# $(call pnr_unit,UNIT)
# Runs the whole flow, then the routed-net and slack report on the final
# database, then the pass criteria of the unit
define pnr_unit
pnr-$(1):
	@if [ -z "$$$$FLOW_HOME" ]; then echo "FAIL pnr $(1): FLOW_HOME is not set"; exit 1; fi
	@work=$(CURDIR)/$(PNR_DIR)/$(1); flow="$$(MAKE) --no-print-directory \
	  -f $$$$FLOW_HOME/Makefile DESIGN_CONFIG=$(PNR_CONFIG) WJR_PNR_UNIT=$(1) \
	  WORK_HOME=$$$$work NUM_CORES=$(PNR_CORES)"; \
	mkdir -p $$$$work; rm -f $$$$work/reports/asap7/$(1)/base/7_signoff.rpt; \
	echo "pnr $(1): flow log in $$$$work/flow.log"; \
	TMPDIR=/tmp nice -n 5 $$$$flow > $$$$work/flow.log 2>&1 \
	  || { tail -n 20 $$$$work/flow.log; echo "FAIL pnr $(1): flow failed"; exit 1; }; \
	TMPDIR=/tmp nice -n 5 $$$$flow run RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	  RUN_LOG_NAME_STEM=7_signoff > $$$$work/signoff.log 2>&1 \
	  || { tail -n 20 $$$$work/signoff.log; echo "FAIL pnr $(1): sign-off report failed"; exit 1; }; \
	python3 syn/pnr/check.py $(PNR_DIR) $(1)
endef

$(foreach unit,$(PNR_UNITS) $(PNR_SIG_PARTS),$(eval $(call pnr_unit,$(unit))))
