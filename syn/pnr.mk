# Layout
#
#   make pnr                    every unit of PNR_UNITS at its layout size
#   make pnr PNR_UNIT=hmd_seq [PNR_PARAMS="NUM_ANT=16 NUM_LAYERS=2"] [PNR_DIE=84] [PNR_UTIL=40]
#   make pnr-synth PNR_UNIT=...  the flow's synthesis alone, with its cell count
#   make pnr PNR_UNIT=... PNR_GOAL=cts [PNR_FROM=floorplan]
#                               stop after a stage, or resume in the unit's folder
#   make pnr-blocks PNR_UNIT=hmd_demap
#                               the blocks of a hierarchical unit alone, and
#   make pnr PNR_UNIT=hmd_demap PNR_KEEP_BLOCKS=1
#                               the unit on the blocks already laid out
#
# Each unit runs the OpenROAD flow scripts of $(FLOW_HOME) on ASAP7 from
# syn/pnr/config.mk and syn/hmd.sdc in $(BUILD_DIR)/pnr/<unit>/, and then
# syn/pnr/check_pnr.py reads its reports and fails on any miss.

PNR_CORES ?= 3
PNR_DIR    = $(BUILD_DIR)/pnr

# Units and their layout sizes
# Every unit that hmd_top instantiates, each at the smallest size that keeps
# its structure where it is above about 40,000 cells at full size.
PNR_UNITS ?= hmd_seq hmd_stats hmd_recip hmd_egress hmd_regs hmd_ingest hmd_wbuf \
    hmd_demap hmd_kbest hmd_chol hmd_gram hmd_apply

# Units of the top, each instance's module at the start of its line
pnr_top_units = $(sort $(shell sed -n -e 's/^  \(hmd_[a-z0-9_]*\) *\(\#\|u_\).*/\1/p' rtl/hmd_top.v))

PNR_PARAMS_hmd_ingest = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_wbuf   = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_demap  = NUM_LAYERS=2
PNR_PARAMS_hmd_chol   = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_gram   = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_apply  = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_kbest  = NUM_LAYERS=2

# Blocks of the hierarchical layouts
# A unit listed here is laid out with these modules as hard macros (the
# flow's BLOCKS). Each block is laid out first, in the unit's folder, from
# syn/pnr/<block>/config.mk, which reads syn/pnr/config.mk and the same SDC,
# and each block and the unit are then checked on their own.
#
# hmd_demap at 2 layers has two identical lanes (44,988 cells each in
# make syn-unit UNIT=hmd_demap_llr), one block laid out once, and its group
# parameter step (36,760 cells), whose ports are all ports of the unit. That
# leaves the unit its tx store, its group table and the packing of the lane
# outputs. The lane registers its inputs, because its gain and scale
# multipliers take them straight into their partial products, which the half
# cycle that the SDC leaves to an input would not hold (-431.0 ps in
# make syn-unit UNIT=hmd_demap_llr before the register).
PNR_BLOCKS_hmd_demap = hmd_demap_param hmd_demap_llr

# Square dies for units with many port bits, in microns
# hmd_ingest needs the room of its 15 sample-buffer macros (about
# 42,000 um2 with their halos) as well as that of its pins, and hmd_egress
# that of its 27 register-file macros (7,017 um2 without their halos), which
# left the hold buffers of their write ports no room on a 130 um die.
# hmd_demap at 2 layers (2,329 port bits) and hmd_apply (3,090 port bits,
# 40,400 um2) are sized by their cells, and hmd_gram (13,656 port bits) and
# hmd_chol (13,984) by their pins.
PNR_DIE_hmd_seq         = 84
PNR_DIE_hmd_egress      = 170
PNR_DIE_hmd_ingest      = 300
PNR_DIE_hmd_wbuf        = 183
PNR_DIE_hmd_chol        = 710
PNR_DIE_hmd_gram        = 694

# Utilization of hmd_demap on its blocks
# The block dies are 49,500 um2 of its 50,800 um2, and its own registers
# sit at its ports and between the blocks, where the clock tree reaches them
# up to 480 ps apart. At 40% (a 361 um die) the hold repair after clock-tree
# synthesis stopped at its limit of buffers (RSZ-0060) with the lane inputs
# still 65 ps short. At 60% (a 295 um die) it has half the hold misses and
# needs about 2,100 buffers.
PNR_UTIL_hmd_demap      = 60

# Stages and effort
# PNR_GOAL stops the flow after a stage (floorplan, place, cts, grt, route or
# finish). A run that stops early prints the worst slack of each corner at the
# last stage and fails, because only a finished layout is checked. PNR_FROM
# runs the flow again from a stage in the unit's folder with the results of
# the stages before it. The flow would otherwise redo a synthesis of an hour
# whenever any RTL file or the SDC is newer than its netlist. Resuming from
# floorplan copies the current SDC over the one taken with the netlist and
# rewrites the flow's 1_synth.sdc from it, so that the layout is constrained
# by the SDC of the checkout while the netlist is kept.
PNR_GOAL ?= finish
PNR_FROM ?=
pnr_stages        = floorplan place cts grt route finish
pnr_steps_floorplan = do-1_synth do-floorplan
pnr_steps_place   = do-place
pnr_steps_cts     = do-cts
pnr_steps_grt     = do-5_1_grt
pnr_steps_route   = do-5_2_route do-5_3_fillcell do-5_route do-5_route.sdc
pnr_steps_finish  = do-finish
pnr_position      = $(strip $(foreach n,1 2 3 4 5 6,$(if $(filter $(1),$(word $(n),$(pnr_stages))),$(n))))
pnr_resume_steps  = $(foreach stage,$(wordlist $(call pnr_position,$(PNR_FROM)),$(call pnr_position,$(PNR_GOAL)),$(pnr_stages)),$(pnr_steps_$(stage)))
pnr_flow_goal     = $(if $(filter finish,$(PNR_GOAL)),finish,$(PNR_GOAL))

# Flow settings of the large units
# Units above 150,000 cells get flow variables that lower the effort where
# the stage reports still show every miss. Global placement runs without its
# timing-driven and routability-driven iterations, which resize the whole
# netlist again and again, and global routing skips its incremental repair
# of the design and timing. The clock-tree stage keeps its setup and hold
# repair, and every stage still reports the slack of each corner.
#
# The timing-driven placement is also where the flow removes the buffers of
# synthesis, so the floorplan removes them instead. ABC drives a wide fanout
# through a chain of BUFx2 with ten loads each, and with the chains kept
# hmd_demap was 1,107 ps short after placement on a path through 18 of them
# (the scale operand of the LLR multipliers). The placement's design repair
# then buffers every such net as a tree.
PNR_FLOW_LARGE = GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 SKIP_INCREMENTAL_REPAIR=1 REMOVE_ABC_BUFFERS=1

# The dies sized by their pins are about 6% utilized, and global placement
# sizes its density grid by the die, 1,024 bins a side on the 694 um die of
# hmd_gram. Its first pass took 29 minutes there against 6 minutes for the
# 318 um core of hmd_apply. A grid of 256 bins a side (2.7 um bins, about ten
# rows each) is fine enough for so sparse a core.
PNR_FLOW_PIN_BOUND = GLOBAL_PLACEMENT_ARGS="-bin_grid_count 256"
PNR_FLOW_hmd_chol  = $(PNR_FLOW_LARGE) $(PNR_FLOW_PIN_BOUND)
PNR_FLOW_hmd_gram  = $(PNR_FLOW_LARGE) $(PNR_FLOW_PIN_BOUND)
PNR_FLOW_hmd_apply = $(PNR_FLOW_LARGE)

# hmd_demap on its blocks keeps 8,399 cells of its own, so it is laid out at
# full effort, and like its blocks it has its synthesis buffers removed at
# the floorplan. Its hold repair and that of its blocks aim 10 ps above zero,
# because the unit met hold by 6.4 ps at BC after detailed routing and the
# lane by 5.4 ps.
PNR_FLOW_hmd_demap = REMOVE_ABC_BUFFERS=1 HOLD_SLACK_MARGIN=10

# Placement density of hmd_egress
# Its 27 register-file macros are placed along the die edges. At the default
# density of 0.60, detailed placement after global routing found no site for
# 14 of the wire buffers that the routing's design repair added (DPL-0036),
# and at 0.45 it places every one.
PNR_FLOW_hmd_egress = PLACE_DENSITY=0.45

# Hold margin of hmd_stats
# The port-fed registers of hmd_stats (rx_stray_ctx into stray_ctx_reg, for
# one) met hold by 0.3 ps at WC after clock-tree synthesis, and detailed
# routing took 2 ps of that, so its hold repair aims 15 ps above zero.
PNR_FLOW_hmd_stats = HOLD_SLACK_MARGIN=15

# Sample-buffer macros of hmd_ingest
# The macros are placed by syn/pnr/ingest_macros.tcl, with their pin edges
# on wide channels and 12 um clear of the port pins.
#
# The clock tree gives the macros a tree of their own, balanced against that
# of the registers. It had clustered them by four within 168 um, with one
# leaf buffer driving 135 fF, so that a macro's clock came 70 ps after that
# of its write-data registers at WC with a 537 ps slew, and 1,295 endpoints
# failed hold. Clusters of at most two within 40 um put one leaf by each
# pair of facing columns. On the automatic macro placement, clusters of two
# left no macro input short of hold before repair. A cluster size of one
# crashes the clock-tree tool.
#
# The repairs aim above zero, because the parasitics of global routing took
# up to 29 ps of setup from the paths of rst_n to the valid and ready outputs
# after clock-tree synthesis, and the incremental routing after the hold
# repair left 19 endpoints up to 13.7 ps short of hold at BC.
PNR_FLOW_hmd_ingest = MACRO_PLACEMENT_TCL=$(CURDIR)/syn/pnr/ingest_macros.tcl \
    CTS_ARGS="-sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 -macro_clustering_max_diameter 40" \
    SETUP_SLACK_MARGIN=30 HOLD_SLACK_MARGIN=20

# A run that stops early skips the flow's metrics reports, which a finished
# run needs for its check. At the floorplan of hmd_demap (152,307 cells) they
# were still in the power report after eight minutes on a loaded machine, and
# the whole stage took three minutes without them. The stage hook gives the
# slack of each corner instead.
pnr_flow_settings = $(PNR_FLOW) $(if $(filter finish,$(PNR_GOAL)),,SKIP_REPORT_METRICS=1)

PNR_UNIT   ?=
PNR_PARAMS ?= $(PNR_PARAMS_$(PNR_UNIT))
PNR_DIE    ?= $(PNR_DIE_$(PNR_UNIT))
PNR_UTIL   ?= $(PNR_UTIL_$(PNR_UNIT))
PNR_FLOW   ?= $(PNR_FLOW_$(PNR_UNIT))
PNR_BLOCKS ?= $(PNR_BLOCKS_$(PNR_UNIT))
pnr_tag     = $(PNR_UNIT)$(subst $(space),,$(subst =,,$(addprefix _,$(PNR_PARAMS))))

.PHONY: pnr pnr-unit pnr-synth pnr-blocks

ifeq ($(PNR_UNIT),)
pnr:
	@missing="$(filter-out $(PNR_UNITS),$(pnr_top_units))"; \
	if [ -z "$(pnr_top_units)" ]; then echo "FAIL pnr: no unit found in rtl/hmd_top.v"; exit 1; fi; \
	if [ -n "$$missing" ]; then echo "FAIL pnr: units of hmd_top without a layout: $$missing"; exit 1; fi
	@failed=""; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL pnr:$$failed"; exit 1; fi; \
	echo "PASS pnr: $(words $(PNR_UNITS)) units"
else
pnr: pnr-unit
endif

# Run the flow targets $(1) in the unit's own folder, from an empty folder
# unless $(2) is set, and fail when the flow fails
define pnr_flow
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f rtl/$(PNR_UNIT).v || { echo "pnr: rtl/$(PNR_UNIT).v not found"; exit 1; }
	@$(if $(2),test -d $(PNR_DIR)/$(pnr_tag) || { echo "pnr: no earlier run in $(PNR_DIR)/$(pnr_tag)"; exit 1; },$(if $(filter 1,$(PNR_KEEP_BLOCKS)),rm -rf $(foreach kind,objects logs reports results,$(PNR_DIR)/$(pnr_tag)/$(kind)/asap7/$(PNR_UNIT)),rm -rf $(PNR_DIR)/$(pnr_tag)) && mkdir -p $(PNR_DIR)/$(pnr_tag))
	@echo "[pnr $(pnr_tag)] flow started $$(date -u +%H:%M:%S) for $(strip $(1)), log in $(PNR_DIR)/$(pnr_tag)/flow.log"
	@start=$$(date +%s); \
	cd $(PNR_DIR)/$(pnr_tag) && env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp TERM=xterm \
	    $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	    WORK_HOME=$(abspath $(PNR_DIR)/$(pnr_tag)) FLOW_VARIANT=base NUM_CORES=$(PNR_CORES) \
	    PNR_ROOT=$(CURDIR) PNR_UNIT=$(PNR_UNIT) PNR_PARAMS="$(PNR_PARAMS)" PNR_DIE=$(PNR_DIE) PNR_UTIL=$(PNR_UTIL) \
	    PNR_BLOCKS="$(PNR_BLOCKS)" PNR_KEEP_BLOCKS=$(PNR_KEEP_BLOCKS) \
	    $(pnr_flow_settings) $(1) $(if $(2),>>,>) flow.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) $(if $(2),>>,>) runtime.txt; \
	if [ $$status -ne 0 ]; then tail -n 20 flow.log; echo "[pnr $(pnr_tag)] flow failed"; \
	    $(if $(filter finish,$(PNR_GOAL)),,exit 1;) fi
endef

# Copy the SDC of the checkout into a kept synthesis
define pnr_sdc_refresh
	@cp syn/hmd.sdc $(PNR_DIR)/$(pnr_tag)/results/asap7/$(PNR_UNIT)/base/1_2_yosys.sdc
endef

# Check each block of a hierarchical layout, then the unit unless $(1) is
# set, and fail on a miss in any of them
define pnr_check
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	    $(PYTHON) syn/pnr/check_pnr.py --name $(pnr_tag)/$$block --unit $$block --nickname $(PNR_UNIT)_$$block \
	        --work $(PNR_DIR)/$(pnr_tag) --platform asap7 --variant base || status=1; \
	done; \
	$(if $(1),,$(PYTHON) syn/pnr/check_pnr.py --name $(pnr_tag) --unit $(PNR_UNIT) \
	    --work $(PNR_DIR)/$(pnr_tag) --platform asap7 --variant base || status=1;) \
	exit $$status
endef

# The flow builds the blocks only for its build_macros target.
# make pnr-blocks lays out and checks the blocks of a unit alone, and
# make pnr PNR_KEEP_BLOCKS=1 then lays out the unit with them as they are.
ifeq ($(PNR_GOAL)$(PNR_FROM),finish)
pnr-unit:
	$(call pnr_flow,$(if $(PNR_BLOCKS),build_macros) finish)
	$(pnr_check)
else
pnr-unit:
	@test -n "$(call pnr_position,$(PNR_GOAL))" || { echo "pnr: PNR_GOAL=$(PNR_GOAL) is not one of $(pnr_stages)"; exit 1; }
	@test -z "$(PNR_FROM)" -o -n "$(call pnr_position,$(PNR_FROM))" || { echo "pnr: PNR_FROM=$(PNR_FROM) is not one of $(pnr_stages)"; exit 1; }
	$(if $(filter floorplan,$(PNR_FROM)),$(pnr_sdc_refresh))
	$(if $(PNR_FROM),$(call pnr_flow,$(pnr_resume_steps),keep),$(call pnr_flow,$(if $(PNR_BLOCKS),build_macros) $(pnr_flow_goal)))
	$(if $(filter finish,$(PNR_GOAL)),$(pnr_check))
	$(if $(filter finish,$(PNR_GOAL)),,@cat $$(ls -tr $(PNR_DIR)/$(pnr_tag)/reports/asap7/$(PNR_UNIT)/base/*_corners.rpt | tail -n 1) \
	    | sed -e 's/^/[pnr $(pnr_tag)] /'; echo "FAIL pnr $(pnr_tag): stopped after $(PNR_GOAL), not checked"; exit 1)
endif

pnr-blocks:
	@test -n "$(PNR_BLOCKS)" || { echo "pnr: $(PNR_UNIT) has no blocks"; exit 1; }
	@test "$(PNR_KEEP_BLOCKS)" != 1 || { echo "pnr: pnr-blocks lays the blocks out again, so it takes no PNR_KEEP_BLOCKS=1"; exit 1; }
	$(call pnr_flow,build_macros)
	$(call pnr_check,x)

pnr-synth:
	$(call pnr_flow,synth)
	@grep -A 12 "^=== $(PNR_UNIT) ===" $(PNR_DIR)/$(pnr_tag)/reports/asap7/$(PNR_UNIT)/base/synth_stat.txt \
	    | grep -E "cells$$" | sed -e 's/^ */[pnr $(pnr_tag)] cells and area: /' \
	    || { echo "FAIL pnr-synth $(pnr_tag)"; exit 1; }
