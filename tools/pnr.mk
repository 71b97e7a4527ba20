# Place and route with laypnr under the OpenROAD flow scripts

PNR_DIR := $(BUILD)/pnr
PNR_TOP ?= $(TOP)
PNR_CORES ?= $(BUILD_THREADS)
PNR_ROUTER ?= $(shell command -v $(LAYPNR))
PNR_WORK = $(PNR_DIR)/$(PNR_TOP)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_SUMMARY := $(PYTHON) $(IMF_ROOT)/tools/pnr_summary.py

ifeq ($(PNR_TOP),$(TOP))
PNR_SYNTH_DIR = $(SYNTH_DIR)
PNR_SYNTH := synth
else
PNR_SYNTH_DIR = $(SYNTH_DIR)/units/$(PNR_TOP)
PNR_SYNTH = synth-unit UNIT=$(PNR_TOP)
endif
PNR_NETLIST = $(PNR_SYNTH_DIR)/$(PNR_TOP).v

.PHONY: pnr pnr-layout pnr-report

# Lay out the whole design, or one unit with PNR_TOP=name, then prove the
# routed netlist equal to the RTL
pnr:
	@status=0; \
	$(MAKE) -s --no-print-directory pnr-layout PNR_TOP=$(PNR_TOP) || status=1; \
	if [ -s $(PNR_RESULTS)/6_final.v ]; then \
	  $(MAKE) -s --no-print-directory equiv-routed PNR_TOP=$(PNR_TOP) || status=1; \
	else \
	  echo "pnr: $(PNR_TOP) has no routed netlist, so the routed equivalence check cannot run"; \
	  status=1; \
	fi; \
	if [ $$status -eq 0 ]; then echo "pnr: $(PNR_TOP) PASSED, layout and routed equivalence"; \
	else echo "pnr: $(PNR_TOP) FAILED"; fi; \
	exit $$status

# Lay out the netlist even where the synthesis estimate misses the clock,
# since the layout's own timing decides
pnr-layout: synth-env
	@test -n "$(PNR_ROUTER)" || { echo "pnr: FAILED, $(LAYPNR) is not installed"; exit 1; }
	@rm -rf $(PNR_WORK)
	@rm -f $(PNR_NETLIST)
	@$(MAKE) -s --no-print-directory $(PNR_SYNTH) || \
	  echo "pnr: synthesis of $(PNR_TOP) failed its own check, laying out its netlist if there is one"
	@test -s $(PNR_NETLIST) || { echo "pnr: $(PNR_TOP) FAILED, synthesis wrote no netlist"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $(PNR_TOP) from $(PNR_NETLIST) on $(PNR_CORES) cores, log in $(PNR_WORK)/flow.log"
	@start=$$(date +%s); \
	cd $(PNR_WORK) && TMPDIR=/tmp $(MAKE) -f $$FLOW_HOME/Makefile \
	  DESIGN_CONFIG=$(IMF_ROOT)/syn/config.mk WORK_HOME=$(PNR_WORK) \
	  IMF_ROOT=$(IMF_ROOT) IMF_NETLIST=$(PNR_NETLIST) \
	  IMF_ROUTER=$(PNR_ROUTER) DESIGN_NAME=$(PNR_TOP) \
	  NUM_CORES=$(PNR_CORES) > $(PNR_WORK)/flow.log 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_WORK)/seconds.txt; \
	if [ $$rc -ne 0 ]; then \
	  tail -30 $(PNR_WORK)/flow.log; echo "pnr: $(PNR_TOP) FAILED, the flow stopped (exit $$rc)"; \
	  exit 1; \
	fi
	@$(MAKE) -s --no-print-directory pnr-report PNR_TOP=$(PNR_TOP)

# Print the figures of the last layout of PNR_TOP
pnr-report:
	@$(PNR_SUMMARY) $(PNR_WORK) $(PNR_TOP) \
	  $(if $(wildcard $(PNR_WORK)/seconds.txt),--seconds $$(cat $(PNR_WORK)/seconds.txt))
