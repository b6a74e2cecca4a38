# Hamadan-MIMO layout of one unit on ASAP7

# PNR_ROOT, PNR_UNIT and PNR_PARAMS come from the make fragment of the
# repository, PNR_PARAMS as NAME=VALUE words.
export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Hierarchical layout
# A unit that lists PNR_BLOCKS is laid out with those modules as hard macros
# (the flow's BLOCKS). Each block has a folder of its own here, named after
# the module, whose config.mk names the block and its parent unit and then
# reads this file, so that a block is laid out with the settings and the SDC
# of every unit. Its results go under the parent's nickname followed by the
# block's name, where the flow looks for them.
#
# With PNR_KEEP_BLOCKS=1 the parent takes the blocks' results as they are,
# and BLOCKS stays empty. The flow's rule for a block's abstract would
# otherwise run the block's whole flow again whenever any file of the RTL
# list is newer than the block's netlist, an hour for each block.
ifneq ($(strip $(PNR_BLOCK_PARENT)),)
export DESIGN_NICKNAME = $(PNR_BLOCK_PARENT)_$(PNR_UNIT)
export BLOCKS          =
else ifeq ($(PNR_KEEP_BLOCKS),1)
export BLOCKS          =
PNR_KEPT_BLOCKS        = $(PNR_BLOCKS)
else
export BLOCKS          = $(PNR_BLOCKS)
endif
PNR_MACRO_BLOCKS = $(strip $(BLOCKS) $(PNR_KEPT_BLOCKS))

# Sources
# Every file of the RTL list is read, so that the unit finds its submodules.
# Variables that run a shell are expanded once, with :=, because make
# expands every exported variable for each $(shell) call, which took the
# flow's parse from about 2 s to 40 s for each of its many sub-makes.
#
# A parent leaves out the source of each block, whose module the slang
# front end then imports from the block's Liberty model as a black box.
# With the source read, blackboxing the module by name still sets every
# parameter of its body on the cell, localparams included, which the
# hierarchy check then rejects against the model.
export VERILOG_FILES       := $(filter-out $(addprefix $(PNR_ROOT)/rtl/,$(addsuffix .v,$(PNR_MACRO_BLOCKS))), \
    $(addprefix $(PNR_ROOT)/,$(filter %.v,$(shell sed -e 's://.*$$::' $(PNR_ROOT)/rtl/hmd.f))))
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl
export VERILOG_TOP_PARAMS   = $(subst =, ,$(PNR_PARAMS))
export SYNTH_HDL_FRONTEND   = slang
# The RTL is Verilog-2005, and the slang front end is told so, as in lint,
# elaboration and make synth. It would otherwise read it as SystemVerilog,
# whose keywords (within, for one) are free names in Verilog-2005.
export SYNTH_SLANG_ARGS     = --std 1364-2005
export SYNTH_ARGS           = -noabc

# Constraints
# The layout reads the synthesis SDC unchanged. Its clock period is named
# by a variable, which the flow's own period search does not follow.
export SDC_FILE               = $(PNR_ROOT)/syn/hmd.sdc
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -n -e 's/^set period \([0-9.]*\).*/\1/p' $(SDC_FILE))

# Corners
# A block's timing models are written per corner, <block>_WC.lib and
# <block>_BC.lib, and each corner reads its own. The fakeram models have one
# corner, which both read.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(PNR_MACRO_LIBS) $(PNR_BLOCK_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(PNR_MACRO_LIBS) $(PNR_BLOCK_LIBS_BC)

# Memory macros
# A RAM wrapper above 4,096 bits is built from these macros while the design
# is read, in the same way as in synthesis.
PNR_MACRO_NAMES        = $(basename $(notdir $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef)))
export PNR_MACRO_LIBS  = $(foreach name,$(PNR_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export ADDITIONAL_LEFS = $(foreach name,$(PNR_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(PNR_MACRO_LIBS)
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

# The power grid of a parent of blocks rings its core on M5 and M6, 1.7 um
# wide with its offset, which the default core margin of 1 um cannot hold.
ifneq ($(PNR_MACRO_BLOCKS),)
export CORE_MARGIN = 2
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

# Reset setup timing from clock-tree synthesis on
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/reset_setup.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr/stage_corners.tcl

# Blocks as macros
# The flow adds each block's LEF and GDS to the parent, and its Liberty
# model as <block>_typ.lib, which the block's flow does not write when it
# has corners. The synthesis of the parent reads the slow-corner model
# instead, only to take the block as a black box, and the layout reads the
# model of each corner. The models are written with the block's abstract, so
# they are made by the rule of its LEF.
pnr_block_dir = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(FLOW_VARIANT)
PNR_BLOCK_LIBS_WC = $(foreach block,$(PNR_MACRO_BLOCKS),$(call pnr_block_dir,$(block))/$(block)_WC.lib)
PNR_BLOCK_LIBS_BC = $(foreach block,$(PNR_MACRO_BLOCKS),$(call pnr_block_dir,$(block))/$(block)_BC.lib)
ifneq ($(strip $(BLOCKS)),)
override BLOCK_TYP_LIBS = $(PNR_BLOCK_LIBS_WC)
$(foreach block,$(BLOCKS),$(eval $(call pnr_block_dir,$(block))/$(block)_WC.lib \
    $(call pnr_block_dir,$(block))/$(block)_BC.lib: $(call pnr_block_dir,$(block))/$(block).lef ;))
endif

# Kept blocks
# Add the views that the flow adds for BLOCKS. A missing view stops the
# flow, because no rule builds it.
ifneq ($(strip $(PNR_KEPT_BLOCKS)),)
export ADDITIONAL_LEFS += $(foreach block,$(PNR_KEPT_BLOCKS),$(call pnr_block_dir,$(block))/$(block).lef)
export ADDITIONAL_LIBS += $(PNR_BLOCK_LIBS_WC)
export ADDITIONAL_GDS  += $(foreach block,$(PNR_KEPT_BLOCKS),$(call pnr_block_dir,$(block))/6_final.gds)
endif

# A parent of blocks takes the platform's grid for a parent, with the memory
# macros of its own logic connected on M4 (syn/pnr/blocks_pdn.tcl).
ifneq ($(PNR_MACRO_BLOCKS),)
export PDN_TCL = $(PNR_ROOT)/syn/pnr/blocks_pdn.tcl
endif

# A block is routed up to M5 with its own power grid up to M5, which the
# parent's grid meets on M6 (the platform's grid for a parent of blocks), so
# that the parent routes over it on M6 and M7.
ifneq ($(strip $(PNR_BLOCK_PARENT)),)
export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# A block is of the size of the small units, so it keeps the timing- and
# routability-driven global placement and the repair after global routing,
# which the flow settings of a large parent turn off. The first block of
# hmd_demap, laid out with them off, went from -12.3 ps at WC after
# clock-tree synthesis to -76.5 ps after global routing. It still has its
# synthesis buffers removed at the floorplan.
ifneq ($(strip $(PNR_BLOCK_PARENT)),)
override GPL_TIMING_DRIVEN       = 1
override GPL_ROUTABILITY_DRIVEN  = 1
override SKIP_INCREMENTAL_REPAIR = 0
override GLOBAL_PLACEMENT_ARGS   =
endif
