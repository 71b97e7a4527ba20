# Tool commands and options

COMMA := ,

POPPY ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR ?= laypnr
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
SBY ?= sby
SIM_THREADS ?= 1
BUILD_THREADS ?= 2

# Tools of the machine image, which no package provides
IMAGE_TOOLS := $(POPPY) $(GATESYN) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) \
  $(VERIBLE_FORMAT) $(SBY) yosys

.PHONY: tools-check

tools-check:
	@status=0; for tool in $(IMAGE_TOOLS); do \
	  if command -v $$tool > /dev/null 2>&1; then \
	    echo "tools: found $$tool"; \
	  else \
	    echo "tools: MISSING $$tool, which no package provides"; status=1; \
	  fi; \
	done; exit $$status

# Paths inside templates stay as $IMF_ROOT, so that the mutant runner can
# point them at a patched copy of rtl/.
ROOT_REF := $$IMF_ROOT
RTL_LIST_REF := $(ROOT_REF)/rtl/imf.f
TB_LIST_REF := $(ROOT_REF)/dv/tb/imf_tb.f
PROPS_LIST_REF := $(ROOT_REF)/formal/props.f

# Checked tops, each as top=file list, for lint, elab and the mutants'
# build check. A new block adds its pair here.
IFM_TOP := imf_ifm_top
IFM_RTL_LIST := $(IMF_ROOT)/rtl/imf_ifm.f
CHECK_TOPS := imf_top=$(IMF_ROOT)/rtl/imf.f $(IFM_TOP)=$(IFM_RTL_LIST) \
  imf_cpc_top=$(IMF_ROOT)/rtl/imf_cpc.f

# Run a command once per checked top, with $$top and $$list set, and fail
# after all tops when any of them failed
FOR_EACH_TOP = status=0; for pair in $(CHECK_TOPS); do \
  top=$${pair%%=*}; list=$${pair\#*=}; \
  $(PYTHON) $(IMF_ROOT)/scripts/flist.py --check $$list || { status=1; continue; }; \
  echo "$(1) $$top"; echo "  $(2)"; \
  ( $(2) ) || { echo "$(1) $$top FAILED"; status=1; }; \
  done; exit $$status

# Lint
LINT_DIR := $(BUILD)/lint
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module $$top \
  $(IMF_ROOT)/lint/verilator.vlt
# Allow a default in a unique case. The units keep one so that an
# unreachable state still has a defined next state.
SLANG_LINT := $(SLANG) --top $$top --quiet -Wextra -Werror \
  -Wno-case-redundant-default

.PHONY: lint-verilator lint-verilator-asap7 lint-slang lint-slang-asap7 \
  lint-format

lint: lint-verilator lint-verilator-asap7 lint-slang lint-slang-asap7 \
  lint-format
	@echo "lint: all checks passed"

lint-verilator: check-rtl
	@$(call FOR_EACH_TOP,lint: verilator -Wall$(COMMA) simulation build of,$(VERILATOR_LINT) -f $$list)

lint-verilator-asap7: check-rtl
	@$(call FOR_EACH_TOP,lint: verilator -Wall$(COMMA) ASAP7 macro build of,$(VERILATOR_LINT) +define+IMF_ASAP7_MACROS $(MACRO_STUBS) -f $$list)

lint-slang: check-rtl
	@$(call FOR_EACH_TOP,lint: slang$(COMMA) simulation build of,$(SLANG_LINT) -f $$list)

lint-slang-asap7: check-rtl
	@$(call FOR_EACH_TOP,lint: slang$(COMMA) ASAP7 macro build of,$(SLANG_LINT) -D IMF_ASAP7_MACROS $(MACRO_STUBS) -f $$list)

lint-format:
	@echo "lint: format check of rtl/"
	@test -n "$(RTL_SOURCES)" || { echo "  no source in rtl/"; exit 1; }
	@status=0; for file in $(RTL_SOURCES); do \
	  if $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1; then \
	    echo "  formatted      $${file#$(IMF_ROOT)/}"; \
	  else \
	    echo "  NOT FORMATTED  $${file#$(IMF_ROOT)/}"; status=1; \
	  fi; \
	done; exit $$status

# Elaboration
ELAB_DIR := $(BUILD)/elab
GATESYN_LINT := $(GATESYN) lint --top $$top --rules chip --no-latches

.PHONY: elab-sim elab-asap7

elab: elab-sim elab-asap7
	@echo "elab: both builds read clean"

elab-sim: check-rtl
	@$(call FOR_EACH_TOP,elab: simulation build of,mkdir -p $(ELAB_DIR)/sim/$$top && cd $(ELAB_DIR)/sim/$$top && $(GATESYN_LINT) -f $$list)

elab-asap7: check-rtl
	@$(call FOR_EACH_TOP,elab: ASAP7 macro build of,mkdir -p $(ELAB_DIR)/asap7/$$top && cd $(ELAB_DIR)/asap7/$$top && $(GATESYN_LINT) -D IMF_ASAP7_MACROS --ours $(MACRO_STUBS) --empty-blackboxes -f $$list)

# Simulation
SIM_CACHE := $(BUILD)/sim-cache
SIM_OPTS := --threads $(SIM_THREADS) --build-threads $(BUILD_THREADS)
SIM_RUN := $(POPPY) sim $(SIM_OPTS) --cache {cache} -f $(RTL_LIST_REF) \
  -f $(PROPS_LIST_REF) -f $(TB_LIST_REF) --top $(TB_TOP) --seed {seed} +TEST={name} +SEED={seed} \
  {init} {plusargs}
SIM_UNIT_RUN := $(POPPY) sim $(SIM_OPTS) --cache {cache} -f {flist} \
  --top {top} --seed {seed} +TEST={name} +SEED={seed} {init} {plusargs}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module $(TOP)

# Bench folders below dv/ that the runner takes with --bench, their tests
# labelled FOLDER/NAME. A new block adds its bench and joint bench here.
SIM_BENCHES := ifm ifm_joint cpc cpc_joint

RUNNER := $(PYTHON) $(IMF_ROOT)/scripts/run_tests.py
# Tests that take minutes, started before the rest in every run. The
# coverage run of a block with its own bench labels its tests without the
# folder.
LONG_TESTS := loops_max random_regress cal_cut_sweep cal_latency_phase \
  ifm/scene_false_alarms scene_false_alarms unit/mash/mash
RUNNER_LONG := $(addprefix --long ,$(LONG_TESTS))
RUNNER_SIM_ARGS = --run '$(SIM_RUN)' --unit-run '$(SIM_UNIT_RUN)' \
  --random-init '$(SIM_RANDOM_INIT)' --tb-list '$(TB_LIST_REF)' \
  --units $(UNIT_DIR) $(UNIT_POST) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
  $(foreach bench,$(SIM_BENCHES),--bench $(bench)=$(IMF_ROOT)/dv/$(bench)) \
  --bench-random-init '--two-state=random:{seed} --two-state-module {module}' \
  $(RUNNER_LONG)

# Labels of the tests that make test runs, all when empty
ONLY ?=

test:
	$(RUNNER) $(RUNNER_SIM_ARGS) --out $(BUILD)/test --cache $(SIM_CACHE) \
	  $(addprefix --only ,$(ONLY)) \
	  --check 'regs_h=$(REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_pkg.sv --out $(REGS_H) --check' \
	  --check 'ifm_regs_h=$(IFM_REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_ifm_pkg.sv --out $(IFM_REGS_H) --check' \
	  --check 'cpc_regs_h=$(CPC_REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_cpc_pkg.sv --out $(CPC_REGS_H) --check' \
	  --check 'ifm_taper=$(PYTHON) $(IMF_ROOT)/scripts/gen_ifm_taper.py --check $(IMF_ROOT)/rtl/imf_ifm_repair.sv' \
	  --check 'cpc_tables=$(PYTHON) $(IMF_ROOT)/scripts/gen_cpc_tables.py --check $(IMF_ROOT)/rtl/imf_cpc_corr.sv' \
	  $(TEST_LISTS)

# Coverage
COV_DIR := $(BUILD)/coverage
# The bench is split into many small C++ files. Verilator would otherwise
# join them into one file per build job (--output-groups), which put the
# large test dispatch files back into optimized compiles of over 20 minutes.
# coverage_objs.mk then compiles the files of the test dispatch without
# optimization. Under make -j the C++ build takes make's job slots, and
# alone it runs on COV_JOBS cores.
COV_JOBS ?= $(NPROC)
COV_MAKE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(COV_JOBS))
COV_RANDOM_INIT := +verilator+rand+reset+2
# Coverage runs that a shorter run serves, as label=plusargs. loops_max of
# 1,000 loops hits every line and branch of rtl/ and every bin that its
# 65,535 loops hit, compared point by point, and test runs the full frame.
COV_SHORTER := loops_max=+LOOPS=1000
# Coverage runs left out, as label:seed. Without any random_regress seed the
# other tests hit every line, branch and cover point of rtl/, and seed 1 adds
# the two covergroup bins that only the random regression reaches; the other
# seeds add points of the bench alone, compared point by point. test runs
# every seed.
COV_SKIP := $(foreach seed,2 3 4 5 6 7 8 9 10 11 12 24,random_regress:$(seed))

# Build of bench $(2) into folder $(1) from the file lists $(3)
cov_build = $(VERILATOR) --cc --exe --main --timing --assert --coverage-line \
  --coverage-user --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
  -Wno-style --output-split 20000 --output-split-cfuncs 2000 \
  --output-groups 0 -Mdir $(1)/obj --top-module $(2) $(3) \
  && $(MAKE) --no-print-directory -C $(1)/obj -f V$(2).mk \
  -f $(IMF_ROOT)/tools/coverage_objs.mk $(COV_MAKE_JOBS)

# Run of one test of bench $(2) built in folder $(1)
cov_run = $(1)/obj/V$(2) +TEST={name} +SEED={seed} +verilator+seed+{seed1} \
  +verilator+coverage+file+{dir}/coverage.dat {init} {plusargs}

# Build bench $(2) into folder $(1) from the file lists $(3), run the test
# lists and further runner options $(5) with the bench list $(4), merge the
# data and check it with the further options $(6)
define cov_block
	$(RUNNER) --compile '$(call cov_build,$(1),$(2),$(3))' \
	  --run '$(call cov_run,$(1),$(2))' $(RUNNER_LONG) \
	  --random-init '$(COV_RANDOM_INIT)' --tb-list '$(4)' \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --out $(1) $(5)
	$(VERILATOR_COVERAGE) --write $(1)/merged.dat $(1)/runs/*/coverage.dat
	$(VERILATOR_COVERAGE) --write-info $(1)/merged.info $(1)/merged.dat
	$(PYTHON) $(IMF_ROOT)/scripts/coverage_check.py --root $(IMF_ROOT) \
	  --info $(1)/merged.info --dat $(1)/merged.dat \
	  --exclude $(COVERAGE_EXCLUDE) --min $(COVERAGE_MIN) $(6)
endef

# Blocks with a bench folder dv/NAME of their own, whose bench top is
# imf_NAME_tb, whose RTL is rtl/imf_NAME_*.sv and whose lists are dv/NAME/*.list.
# A new block adds its folder here.
COV_BENCHES := ifm cpc

# Lists that run in the simulator only. The engine's scene tests reach no
# line, branch or bin that its other lists miss, and take minutes each in the
# coverage build, so only test runs them, where their figures are measured.
COV_SIM_ONLY := $(IMF_ROOT)/dv/cpc/scene.list

# Run every block, side by side under make -j, and fail after all when any
# failed
COV_BLOCKS := chirp $(COV_BENCHES)

.PHONY: $(addprefix coverage-,$(COV_BLOCKS))

coverage:
	+@$(MAKE) --no-print-directory -k $(addprefix coverage-,$(COV_BLOCKS)) \
	  || { echo "coverage: a block FAILED"; exit 1; }

coverage-chirp:
	$(call cov_block,$(COV_DIR),$(TB_TOP),-f $(RTL_LIST_REF) -f $(PROPS_LIST_REF) -f $(TB_LIST_REF),$(TB_LIST_REF),$(TEST_LISTS) $(addprefix --add-plusargs ,$(COV_SHORTER)) $(addprefix --skip ,$(COV_SKIP)),)

# A block with its own bench, such as the interference block, from its own
# bench and test lists. The runner takes its lists as top-level ones, so
# that the build runs once before them.
define cov_bench_rule
coverage-$(1):
	@test -n "$$(wildcard $(IMF_ROOT)/dv/$(1)/*.list)" || { echo "coverage: no test list in dv/$(1)/"; exit 1; }
	@mkdir -p $(COV_DIR)/$(1)
	$$(call cov_block,$(COV_DIR)/$(1),imf_$(1)_tb,-f $$(ROOT_REF)/dv/$(1)/$(1).f,$$(ROOT_REF)/dv/$(1)/$(1).f,$$(filter-out $(COV_SIM_ONLY),$$(sort $$(wildcard $(IMF_ROOT)/dv/$(1)/*.list))),--files 'rtl/imf_$(1)_.*\.sv' --plan dv/$(1)/)
endef

$(foreach bench,$(COV_BENCHES),$(eval $(call cov_bench_rule,$(bench))))

# Formal
FORMAL_DIR := $(BUILD)/formal
SBY_FILES := $(sort $(wildcard $(IMF_ROOT)/formal/*.sby))
# Proofs that take minutes, started first so that they do not end the run
FORMAL_FIRST := imf_mash_inv imf_ifm_order_q4 imf_regs_apb

formal:
	@test -n "$(SBY_FILES)" || { echo "formal: no .sby file in formal/"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	$(PYTHON) $(IMF_ROOT)/scripts/run_formal.py --sby '$(SBY)' \
	  --jobs $(NPROC) $(addprefix --first ,$(FORMAL_FIRST)) \
	  --out $(FORMAL_DIR) $(SBY_FILES)

# Mutants
MUTANT_BUILD_CHECK = true $(foreach pair,$(CHECK_TOPS),&& $(SLANG) \
  --top $(firstword $(subst =, ,$(pair))) --quiet \
  -f $(subst $(IMF_ROOT)/,$(ROOT_REF)/,$(lastword $(subst =, ,$(pair)))))

mutants:
	$(PYTHON) $(IMF_ROOT)/scripts/mutants_run.py --root $(IMF_ROOT) \
	  --table $(MUTANT_TABLE) --out $(BUILD)/mutants --jobs $(JOBS) \
	  --build-check '$(MUTANT_BUILD_CHECK)' $(addprefix --only ,$(MUTANT_IDS)) \
	  -- $(RUNNER_SIM_ARGS) $(TEST_LISTS)

# Synthesis and layout
TOOL_INCLUDES := $(filter-out %/tools.mk,$(wildcard $(IMF_ROOT)/tools/*.mk))
-include $(TOOL_INCLUDES)

ifeq ($(shell grep -l '^synth:' $(TOOL_INCLUDES) /dev/null),)
synth:
	@echo "synth: no synthesis flow in tools/"; exit 1
endif

ifeq ($(shell grep -l '^pnr:' $(TOOL_INCLUDES) /dev/null),)
pnr:
	@echo "pnr: no layout flow in tools/"; exit 1
endif
