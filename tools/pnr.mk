# Place and route with laypnr under the OpenROAD flow scripts

PNR_DIR := $(BUILD)/pnr
PNR_TOP ?= $(TOP)
PNR_CORES ?= $(BUILD_THREADS)
PNR_ROUTER ?= $(shell command -v $(LAYPNR))
PNR_WORK := $(PNR_DIR)/$(PNR_TOP)
PNR_SUMMARY := $(PYTHON) $(IMF_ROOT)/tools/pnr_summary.py

ifeq ($(PNR_TOP),$(TOP))
PNR_NETLIST = $(SYNTH_DIR)/$(TOP).v
PNR_SYNTH := synth
else
PNR_NETLIST = $(SYNTH_DIR)/units/$(PNR_TOP)/$(PNR_TOP).v
PNR_SYNTH := synth-unit UNIT=$(PNR_TOP)
endif

.PHONY: pnr

# Lay out the whole design, or one unit with PNR_TOP=name
pnr: synth-env
	@test -n "$(PNR_ROUTER)" || { echo "pnr: FAILED, $(LAYPNR) is not installed"; exit 1; }
	$(MAKE) -s --no-print-directory $(PNR_SYNTH)
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $(PNR_TOP) from $(PNR_NETLIST), log in $(PNR_WORK)/flow.log"
	cd $(PNR_WORK) && TMPDIR=/tmp $(MAKE) -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(IMF_ROOT)/syn/config.mk WORK_HOME=$(PNR_WORK) \
	  IMF_ROOT=$(IMF_ROOT) IMF_NETLIST=$(PNR_NETLIST) \
	  IMF_ROUTER=$(PNR_ROUTER) DESIGN_NAME=$(PNR_TOP) \
	  NUM_CORES=$(PNR_CORES) > $(PNR_WORK)/flow.log 2>&1 || \
	  { tail -30 $(PNR_WORK)/flow.log; echo "pnr: $(PNR_TOP) FAILED"; exit 1; }
	@$(PNR_SUMMARY) $(PNR_WORK) $(PNR_TOP)
