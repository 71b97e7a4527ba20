# Synthesis with gatesyn

SYNTH_DIR := $(BUILD)/synth
SYNTH_SCRIPT := $(IMF_ROOT)/tools/synth.tcl
SYNTH_SUMMARY := $(IMF_ROOT)/tools/synth_summary.sh
SYNTH_UNITS := imf_regs imf_seq imf_ramp imf_pd imf_mash imf_evt imf_mon imf_cal \
  imf_ifm_regs imf_ifm_ctrl imf_ifm_detect imf_ifm_mask imf_ifm_stat imf_ifm_repair \
  imf_cpc_regs imf_cpc_ctrl imf_cpc_corr imf_cpc_solve imf_cpc_track
# Nets of the whole design that keep their names, since its netlist bench
# reads them: the engine's result edge
SYNTH_KEEP_NETS := $(if $(filter imf_cpc_top,$(TOP)),run_done)
SYNTH_ENV = IMF_ROOT=$(IMF_ROOT) SYNTH_THREADS=$(BUILD_THREADS) SYNTH_LIST=$(RTL_LIST)

.PHONY: synth synth-units synth-unit synth-env

synth-env:
	@test -n "$$FLOW_HOME" || { echo "synth: FAILED, FLOW_HOME is not set"; exit 1; }
	@test -d "$$FLOW_HOME/platforms/asap7" || \
	  { echo "synth: FAILED, no asap7 platform in FLOW_HOME"; exit 1; }

# Build the whole design
synth: synth-env check-rtl
	@mkdir -p $(SYNTH_DIR)
	@echo "synth: $(TOP) at the ASAP7 slow corner, log in $(SYNTH_DIR)/synth.log"
	@$(SYNTH_ENV) SYNTH_TOP=$(TOP) SYNTH_OUT=$(SYNTH_DIR) SYNTH_KEEP_NETS="$(SYNTH_KEEP_NETS)" \
	  $(GATESYN) $(SYNTH_SCRIPT) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/synth.log; echo "synth: FAILED"; exit 1; }
	@$(SYNTH_SUMMARY) $(SYNTH_DIR) $(TOP)

# Build each unit alone, for its worst paths
synth-units: synth-env
	@status=0; for unit in $(SYNTH_UNITS); do \
	  if [ -f $(IMF_ROOT)/rtl/$$unit.sv ]; then \
	    $(MAKE) -s --no-print-directory synth-unit UNIT=$$unit || status=1; \
	  else \
	    echo "synth: $$unit FAILED, rtl/$$unit.sv is missing"; status=1; \
	  fi; \
	done; exit $$status

# File list of a unit's block
UNIT_LIST = $(if $(filter imf_ifm_%,$(UNIT)),imf_ifm.f,$(if $(filter imf_cpc_%,$(UNIT)),imf_cpc.f,imf.f))

synth-unit: synth-env
	@test -n "$(UNIT)" || { echo "synth: FAILED, give UNIT=name"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/units/$(UNIT)
	@echo "synth: $(UNIT) alone, log in $(SYNTH_DIR)/units/$(UNIT)/synth.log"
	@$(SYNTH_ENV) SYNTH_TOP=$(UNIT) SYNTH_OUT=$(SYNTH_DIR)/units/$(UNIT) \
	  SYNTH_LIST=$(IMF_ROOT)/rtl/$(UNIT_LIST) \
	  SYNTH_SKIP_MISSING=1 $(GATESYN) $(SYNTH_SCRIPT) \
	  > $(SYNTH_DIR)/units/$(UNIT)/synth.log 2>&1 || \
	  { tail -20 $(SYNTH_DIR)/units/$(UNIT)/synth.log; \
	    echo "synth: $(UNIT) FAILED"; exit 1; }
	@$(SYNTH_SUMMARY) $(SYNTH_DIR)/units/$(UNIT) $(UNIT)
