# Hamadan-MIMO layout of one unit on ASAP7

# PNR_ROOT, PNR_UNIT and PNR_PARAMS come from the make fragment of the
# repository, PNR_PARAMS as NAME=VALUE words.
export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Sources
# Every file of the RTL list is read, so that the unit finds its submodules.
# Variables that run a shell are expanded once, with :=, because make
# expands every exported variable for each $(shell) call, which took the
# flow's parse from about 2 s to 40 s for each of its many sub-makes.
export VERILOG_FILES       := $(addprefix $(PNR_ROOT)/,$(filter %.v,$(shell sed -e 's://.*$$::' $(PNR_ROOT)/rtl/hmd.f)))
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl
export VERILOG_TOP_PARAMS   = $(subst =, ,$(PNR_PARAMS))
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc

# Constraints
# The layout reads the synthesis SDC unchanged. Its clock period is named
# by a variable, which the flow's own period search does not follow.
export SDC_FILE               = $(PNR_ROOT)/syn/hmd.sdc
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -n -e 's/^set period \([0-9.]*\).*/\1/p' $(SDC_FILE))

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
# A RAM wrapper above 4,096 bits is built from these macros while the design
# is read, in the same way as in synthesis.
PNR_MACRO_NAMES        = $(basename $(notdir $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef)))
export ADDITIONAL_LEFS = $(foreach name,$(PNR_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(PNR_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export SYNTH_MEMORY_MAX_BITS  = 4096
export SYNTH_CANONICALIZE_TCL = $(PNR_ROOT)/syn/pnr/ram_macros.tcl
export PNR_RAM_SCRIPT         = $(PNR_ROOT)/syn/ram_macros.py
export MACRO_PLACE_HALO       = 2 2
export GDS_ALLOW_EMPTY        = fake.*

# Full adders are left to ABC.
export ADDER_MAP_FILE =

# Floorplan
# A unit with many port bits is given a square die of PNR_DIE microns,
# about 0.2 um of edge for each port bit, because its pins would crowd a die
# sized by its cells. Any other unit gets a core of PNR_UTIL percent
# utilization.
ifneq ($(strip $(PNR_DIE)),)
export DIE_AREA  = 0 0 $(PNR_DIE) $(PNR_DIE)
export CORE_AREA := 2 2 $(shell expr $(PNR_DIE) - 2) $(shell expr $(PNR_DIE) - 2)
else
export CORE_UTILIZATION = $(or $(PNR_UTIL),40)
endif
export PLACE_DENSITY = 0.60

# Worst slack of each corner, after the final report
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/corners.tcl

# Worst slack of each corner at every stage
# A run stopped early is measured from these, and they show the misses of a
# stage before the next one repairs them.
export POST_FLOORPLAN_TCL    = $(PNR_ROOT)/syn/pnr/stage_corners.tcl
export POST_DETAIL_PLACE_TCL = $(PNR_ROOT)/syn/pnr/stage_corners.tcl
export POST_CTS_TCL          = $(PNR_ROOT)/syn/pnr/stage_corners.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/stage_corners.tcl
