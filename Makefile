# Imphal-FMCW build and verification

export IMF_ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

BUILD ?= $(IMF_ROOT)/build
PYTHON ?= python3
# nproc counts the cores that this process may use, so taskset limits it
NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(shell echo $$(( $(NPROC) / 2 > 0 ? $(NPROC) / 2 : 1 )))
# Job slots of make ci, shared by all its stages
CI_JOBS ?= $(NPROC)
TEST_TIMEOUT ?= 1800
COVERAGE_MIN ?= 90

# Design and bench
# TOP picks the block that synthesis, layout and sign-off build: imf_top,
# the chirp controller, imf_ifm_top, the interference block, or imf_cpc_top,
# the cascade calibration engine
TOP ?= imf_top
TB_TOP := imf_tb
RTL_LIST := $(IMF_ROOT)/rtl/$(if $(filter imf_ifm_top,$(TOP)),imf_ifm.f,$(if \
  $(filter imf_cpc_top,$(TOP)),imf_cpc.f,imf.f))
TB_LIST := $(IMF_ROOT)/dv/tb/imf_tb.f
TEST_LISTS := $(sort $(wildcard $(IMF_ROOT)/dv/tests/*.list))
UNIT_DIR := $(IMF_ROOT)/dv/unit
MACRO_STUBS := $(IMF_ROOT)/lint/asap7_macros.sv
RTL_SOURCES := $(wildcard $(IMF_ROOT)/rtl/*.sv $(IMF_ROOT)/rtl/*.svh)

# Unit bench post-checks, run in the folder of a passing unit test
UNIT_POST := --post 'mash=$(PYTHON) $(IMF_ROOT)/dv/unit/mash/periodogram.py mash_modulus.txt'

# Register headers
REGS_H := $(IMF_ROOT)/sw/imf_regs.h
REGS_GEN := $(PYTHON) $(IMF_ROOT)/scripts/gen_regs_h.py
IFM_REGS_H := $(IMF_ROOT)/sw/imf_ifm_regs.h
IFM_REGS_GEN := $(PYTHON) $(IMF_ROOT)/scripts/gen_ifm_regs_h.py
CPC_REGS_H := $(IMF_ROOT)/sw/imf_cpc_regs.h
CPC_REGS_GEN := $(PYTHON) $(IMF_ROOT)/scripts/gen_cpc_regs_h.py

# Coverage and mutants
COVERAGE_EXCLUDE := $(IMF_ROOT)/dv/coverage/exclusions.txt
MUTANT_TABLE := $(IMF_ROOT)/dv/mutants/mutants.tsv
# Rows run by make mutants, all when empty
MUTANT_IDS ?=
# Options of the draw, such as --add or --relocate once the table exists
MUTANT_DRAW_ARGS ?=

.DEFAULT_GOAL := help

.PHONY: help ci lint elab test coverage formal mutants mutants-draw regs-h \
	regs-h-check synth pnr clean check-rtl check-tb

help:
	@echo "Targets:"
	@echo "  ci        the CI stages side by side on CI_JOBS slots (all cores)"
	@echo "  lint      lint and format check of every shipped build"
	@echo "  elab      read the whole design and refuse latches, loops and bad drivers"
	@echo "  test      unit and top-level tests, register header check"
	@echo "  coverage  line and branch coverage of rtl/ against $(COVERAGE_MIN)%"
	@echo "  formal    bounded proofs in formal/"
	@echo "  mutants   run the committed mutant table"
	@echo "  synth     synthesis of a whole block (TOP=imf_top or imf_ifm_top)"
	@echo "  pnr       place and route of a whole block (TOP as for synth)"
	@echo "  equiv     prove the synthesized netlist equal to the RTL"
	@echo "  gatesim   run a test and an unknown-state check on the netlist"
	@echo "  regs-h    regenerate sw/imf_regs.h, sw/imf_ifm_regs.h and sw/imf_cpc_regs.h"

# CI stages, the longest first. make ci runs them side by side in one make
# of CI_JOBS job slots, which every test, proof and compile of every stage
# takes from. Each stage keeps its log and times in $(CI_DIR).
CI_STAGES = $(addprefix coverage-,$(COV_BLOCKS)) mutants formal test lint elab
CI_TARGETS = $(addprefix ci-,$(CI_STAGES))
CI_DIR := $(BUILD)/ci-stages
CI_STAGE := $(PYTHON) $(IMF_ROOT)/scripts/ci_stage.py --out $(CI_DIR)

ci:
	@rm -rf $(CI_DIR)
	@echo "ci: $(CI_STAGES) on $(CI_JOBS) job slots"
	+@$(MAKE) --no-print-directory -k -j$(CI_JOBS) JOBS=$(CI_JOBS) $(CI_TARGETS); \
	  $(CI_STAGE) --summary $(CI_STAGES)

ci-%:
	@$(CI_STAGE) --name $* --command '$(MAKE) --no-print-directory $*'

# Check inputs
check-rtl:
	@$(PYTHON) $(IMF_ROOT)/scripts/flist.py --check $(RTL_LIST)

check-tb: check-rtl
	@$(PYTHON) $(IMF_ROOT)/scripts/flist.py --check $(TB_LIST)

# Register headers
regs-h:
	$(REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_pkg.sv --out $(REGS_H)
	$(IFM_REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_ifm_pkg.sv --out $(IFM_REGS_H)
	$(CPC_REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_cpc_pkg.sv --out $(CPC_REGS_H)

regs-h-check:
	$(REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_pkg.sv --out $(REGS_H) --check
	$(IFM_REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_ifm_pkg.sv --out $(IFM_REGS_H) --check
	$(CPC_REGS_GEN) --pkg $(IMF_ROOT)/rtl/imf_cpc_pkg.sv --out $(CPC_REGS_H) --check

# Mutant table
mutants-draw:
	$(PYTHON) $(IMF_ROOT)/scripts/mutants_draw.py --rtl $(IMF_ROOT)/rtl \
	  --tests $(IMF_ROOT)/dv/tests --table $(MUTANT_TABLE) $(MUTANT_DRAW_ARGS)

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/coverage \
	  $(BUILD)/formal $(BUILD)/mutants $(BUILD)/sim-cache $(CI_DIR)

# Tool commands live in tools/
include $(IMF_ROOT)/tools/tools.mk
