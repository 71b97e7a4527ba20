# Sign-off of the synthesized netlist with eqcheck and Poppy

SIGNOFF_PLATFORM = $(if $(PLATFORM_DIR),$(PLATFORM_DIR),$(FLOW_HOME)/platforms/asap7)
SIGNOFF_LIB_DIR = $(SIGNOFF_PLATFORM)/lib/NLDM
SIGNOFF_CELL_LIBS = $(addprefix $(SIGNOFF_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SIGNOFF_MACROS := fakeram_256x64 fakeram_256x128 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256
SIGNOFF_MACRO_LIBS = $(patsubst %,$(SIGNOFF_LIB_DIR)/%.lib,$(SIGNOFF_MACROS))

# eqcheck works in EQCHECK_DIR and reads its inputs from in/ below it
EQCHECK_DIR := $(BUILD)/eqcheck
EQCHECK_NETLIST := $(EQCHECK_DIR)/in/$(TOP).v
EQCHECK_CLOCKS := clk_i
# Name the reset, without which the whole design ends with no answer
EQCHECK_RESET := rst_ni: 0
# The engine clears its crossing outputs from a synchronizer of its reset,
# which takes five edges in reset, the shortest reset the blocks allow
EQCHECK_RESET_CYCLES := 5
EQCHECK_WALL ?= 3600
EQCHECK_THREADS ?= $(BUILD_THREADS)

# Gate-level runs of the top-level bench
# Each block has its own bench, tests and unknown-state check
GATESIM_DIR := $(BUILD)/gatesim
ifeq ($(TOP),imf_ifm_top)
GATESIM_TEST ?= i3_sustained_8
GATESIM_XTEST ?= reset
GATESIM_GATE_LIST := $(IMF_ROOT)/dv/gate/imf_ifm_gate.f
GATESIM_TB_LIST := $(IMF_ROOT)/dv/gate/imf_ifm_gate_tb.f
GATESIM_TB_TOP := imf_ifm_tb
GATESIM_XCHECK := $(IMF_ROOT)/dv/gate/imf_ifm_gate_xcheck.sv
else ifeq ($(TOP),imf_cpc_top)
GATESIM_TEST ?= smoke
GATESIM_XTEST ?= reset_midrun
GATESIM_GATE_LIST := $(IMF_ROOT)/dv/gate/imf_cpc_gate.f
GATESIM_TB_LIST := $(IMF_ROOT)/dv/gate/imf_cpc_gate_tb.f
GATESIM_TB_TOP := imf_cpc_tb
GATESIM_XCHECK := $(IMF_ROOT)/dv/gate/imf_cpc_gate_xcheck.sv
else
GATESIM_TEST ?= recipe
GATESIM_XTEST ?= reset_midframe
GATESIM_GATE_LIST := $(IMF_ROOT)/dv/gate/imf_gate.f
GATESIM_TB_LIST := $(TB_LIST)
GATESIM_TB_TOP := $(TB_TOP)
GATESIM_XCHECK := $(IMF_ROOT)/dv/gate/imf_gate_xcheck.sv
endif
GATESIM_SEED ?= 1
GATESIM_TIMEOUT ?= 1800
GATESIM_CELLS = $(wildcard $(SIGNOFF_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(SIGNOFF_PLATFORM)/verilog/stdcell/empty.v
GATESIM_RUN = $(POPPY) sim $(SIM_OPTS) -nospecify +define+IMF_NETLIST \
  $(addprefix -v ,$(GATESIM_CELLS)) -f $(GATESIM_GATE_LIST)

.PHONY: equiv equiv-routed gatesim gatesim-bench gatesim-routed signoff-netlist

# Synthesize the macro build with its inner stages, below eqcheck's folder
signoff-netlist: synth-env check-rtl
	@rm -rf $(EQCHECK_DIR)
	@mkdir -p $(EQCHECK_DIR)/in
	@echo "signoff: synthesizing $(TOP), log in $(EQCHECK_DIR)/synth.log"
	@$(SYNTH_ENV) SYNTH_TOP=$(TOP) SYNTH_OUT=$(EQCHECK_DIR)/in SYNTH_KEEP_NETS="$(SYNTH_KEEP_NETS)" \
	  $(GATESYN) $(SYNTH_SCRIPT) > $(EQCHECK_DIR)/synth.log 2>&1 || \
	  { tail -20 $(EQCHECK_DIR)/synth.log; echo "signoff: synthesis FAILED"; exit 1; }
	@test -s $(EQCHECK_NETLIST) && test -s $(EQCHECK_DIR)/in/stages/hints.lec || \
	  { echo "signoff: FAILED, synthesis left no netlist or no stages"; exit 1; }
	@echo "signoff: netlist $(EQCHECK_NETLIST)"

# Write the reference of top $(2) in folder $(1)/in, with the macros as boxes
define eqcheck_reference
	@for lib in $(SIGNOFF_CELL_LIBS) $(SIGNOFF_MACRO_LIBS); do \
	  test -f $$lib || { echo "eqcheck: FAILED, $$lib is missing"; exit 1; }; \
	done
	@echo "eqcheck: writing the reference of $(2)"
	@cd $(1) && $(GATESYN) ref --top $(2) -D IMF_ASAP7_MACROS=1 \
	  --ignore-assertions $(addprefix --lib ,$(SIGNOFF_MACRO_LIBS)) \
	  --findings in/ref.findings -o in/ref.v -f $(RTL_LIST) > ref.log 2>&1 || \
	  { tail -20 $(1)/ref.log; echo "eqcheck: FAILED, no reference"; exit 1; }
	@cd $(1) && test -s in/ref.v && test -f in/ref.v.boxes || \
	  { echo "eqcheck: FAILED, the reference or its boxes are missing"; exit 1; }
	@cd $(1) && ! grep -q '^stop' in/ref.findings || \
	  { grep '^stop' in/ref.findings; echo "eqcheck: FAILED, the reference stopped"; exit 1; }
	@cd $(1) && grep -E '^(x|z|undriven|latch|full_case|parallel_case) ' \
	  in/ref.findings | sed 's/^/eqcheck: reference finding, held to golden_x free: /' || true
endef

# Prove in/$(2).v in folder $(1) equal to in/ref.v, hinted by in/stages.
# The job is written from the real folder, since eqcheck refuses linked paths.
define eqcheck_prove
	@cd -P $(1) && { \
	  libs=; for lib in $(SIGNOFF_CELL_LIBS) $(SIGNOFF_MACRO_LIBS); do \
	    libs="$$libs'$$(readlink -f $$lib)', "; done; \
	  clocks=; for clock in $(EQCHECK_CLOCKS); do clocks="$$clocks'$$clock', "; done; \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/$(2).v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(2)'"; \
	  echo "verilog_design2_top: '$(2)'"; \
	  echo "liberty_files: [$${libs%, }]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$${clocks%, }]"; \
	  echo "reset: {$(EQCHECK_RESET)}"; \
	  echo "reset_cycles: $(EQCHECK_RESET_CYCLES)"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQCHECK_THREADS)"; \
	  echo "budget_wall_s: $(EQCHECK_WALL)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; \
	} > job.yaml
	@echo "eqcheck: proving $(3), budget $(EQCHECK_WALL) s, log in $(1)/eqcheck.out"
	@cd -P $(1) && start=$$(date +%s); \
	  $(EQCHECK) --config job.yaml > eqcheck.out 2>&1; status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  grep -v 'the search is at work' eqcheck.out | tail -8 | sed 's/^/    /'; \
	  case $$status in \
	    0) echo "eqcheck: PASSED, $(3) is equivalent to the RTL, $$seconds s";; \
	    1) echo "eqcheck: FAILED, not equivalent (exit 1), $$seconds s";; \
	    2) echo "eqcheck: FAILED, no answer within the budget (exit 2), $$seconds s";; \
	    3) echo "eqcheck: FAILED, the netlist was refused (exit 3)";; \
	    4) echo "eqcheck: FAILED, the job, a library or the reference was refused (exit 4)";; \
	    *) echo "eqcheck: FAILED, the tool could not run (exit $$status)";; \
	  esac; \
	  test $$status -eq 0
endef

# Prove the whole netlist equal to the RTL, with the macros compared at their pins
equiv: signoff-netlist
	$(call eqcheck_reference,$(EQCHECK_DIR),$(TOP))
	$(call eqcheck_prove,$(EQCHECK_DIR),$(TOP),$(TOP))

# Prove the routed netlist of the last layout of PNR_TOP equal to the RTL.
# The inner stages of the synthesis that the layout started from are the hints.
EQCHECK_ROUTED_DIR = $(BUILD)/eqcheck-routed/$(PNR_TOP)

equiv-routed: synth-env check-rtl
	@test -s $(PNR_RESULTS)/6_final.v || \
	  { echo "eqcheck: FAILED, no routed netlist of $(PNR_TOP), run make pnr"; exit 1; }
	@test -s $(PNR_SYNTH_DIR)/stages/hints.lec || \
	  { echo "eqcheck: FAILED, no synthesis stages in $(PNR_SYNTH_DIR)"; exit 1; }
	@rm -rf $(EQCHECK_ROUTED_DIR)
	@mkdir -p $(EQCHECK_ROUTED_DIR)/in
	@cp $(PNR_RESULTS)/6_final.v $(EQCHECK_ROUTED_DIR)/in/$(PNR_TOP).v
	@cp -r $(PNR_SYNTH_DIR)/stages $(EQCHECK_ROUTED_DIR)/in/stages
	$(call eqcheck_reference,$(EQCHECK_ROUTED_DIR),$(PNR_TOP))
	$(call eqcheck_prove,$(EQCHECK_ROUTED_DIR),$(PNR_TOP),the routed netlist of $(PNR_TOP))

# Run one top-level test on netlist $(2) in folder $(1), then a run from X
# that checks the control outputs on every clock after each reset release
define gatesim_runs
	@for file in $(GATESIM_CELLS); do \
	  test -f $$file || { echo "gatesim: FAILED, cell model $$file is missing"; exit 1; }; \
	done
	@mkdir -p $(1)
	@status=0; for run in test xstart; do \
	  if [ $$run = test ]; then name=$(GATESIM_TEST); extra=; \
	  else name=$(GATESIM_XTEST); extra=$(GATESIM_XCHECK); fi; \
	  log=$(1)/$$run.log; \
	  echo "gatesim: $$run, test $$name seed $(GATESIM_SEED), log in $$log"; \
	  timeout $(GATESIM_TIMEOUT) $(GATESIM_RUN) --cache $(1)/cache $$extra $(2) \
	    -f $(GATESIM_TB_LIST) --top $(GATESIM_TB_TOP) --seed $(GATESIM_SEED) \
	    +TEST=$$name +SEED=$(GATESIM_SEED) > $$log 2>&1; rc=$$?; \
	  grep -E '^(TEST|SCOREBOARD|XCHECK)' $$log | sed 's/^/    /'; \
	  verdict=PASSED; \
	  if [ $$rc -eq 124 ]; then verdict="FAILED, timed out after $(GATESIM_TIMEOUT) s"; \
	  elif [ $$rc -ne 0 ]; then verdict="FAILED, exit $$rc"; \
	  elif ! grep -q "^TEST $$name PASSED" $$log; then verdict="FAILED, no pass line"; \
	  elif grep -q 'unknown control' $$log; then verdict="FAILED, a RAM saw an unknown control"; \
	  elif [ $$run = xstart ] && \
	    ! grep -Eq '^XCHECK releases [1-9][0-9]* clocks [1-9][0-9]* unknown 0$$' $$log; then \
	    verdict="FAILED, no clean XCHECK line"; \
	  fi; \
	  echo "gatesim: $$run $$verdict"; \
	  [ "$$verdict" = PASSED ] || status=1; \
	done; exit $$status
endef

# Refuse a block without a netlist bench before anything is built
gatesim-bench:
	@test -n "$(GATESIM_GATE_LIST)" || \
	  { echo "gatesim: FAILED, $(TOP) has no netlist bench"; exit 1; }

gatesim: gatesim-bench signoff-netlist check-tb
	$(call gatesim_runs,$(GATESIM_DIR),$(EQCHECK_NETLIST))

# Run the same two tests on the routed netlist of the whole design
gatesim-routed: gatesim-bench check-tb
	@test "$(PNR_TOP)" = "$(TOP)" || \
	  { echo "gatesim: FAILED, the bench needs the whole design, not $(PNR_TOP)"; exit 1; }
	@test -s $(PNR_RESULTS)/6_final.v || \
	  { echo "gatesim: FAILED, no routed netlist of $(TOP), run make pnr"; exit 1; }
	$(call gatesim_runs,$(BUILD)/gatesim-routed,$(PNR_RESULTS)/6_final.v)
