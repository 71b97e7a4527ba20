# Imphal-FMCW layout flow configuration

# Paths come from the caller, so nothing here names this machine.
ifeq ($(strip $(IMF_ROOT)),)
  $(error IMF_ROOT is not set)
endif
ifeq ($(strip $(IMF_NETLIST)),)
  $(error IMF_NETLIST, the synthesized netlist, is not set)
endif
ifeq ($(strip $(IMF_ROUTER)),)
  $(error IMF_ROUTER, the place and route program, is not set)
endif

# Design
export PLATFORM = asap7
export DESIGN_NAME ?= imf_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export OPENROAD_EXE = $(IMF_ROUTER)

# Take the netlist of synthesis as it is
export SYNTH_NETLIST_FILES = $(IMF_NETLIST)
export VERILOG_FILES = $(IMF_NETLIST)
export SDC_FILE = $(IMF_ROOT)/syn/imf.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
IMF_MACROS = fakeram_256x64 fakeram_256x128 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(IMF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(IMF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55

# Time the reset once placement has buffered it
export PRE_CTS_TCL = $(IMF_ROOT)/syn/time_reset.tcl

# Report setup and hold for each corner apart
export POST_FINAL_REPORT_TCL = $(IMF_ROOT)/syn/corner_report.tcl
