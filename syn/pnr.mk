# Layout
#
#   make pnr                    every unit of PNR_UNITS at its layout size
#   make pnr PNR_UNIT=hmd_seq [PNR_PARAMS="NUM_ANT=16 NUM_LAYERS=2"] [PNR_DIE=84] [PNR_UTIL=40]
#   make pnr-synth PNR_UNIT=...  the flow's synthesis alone, with its cell count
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
    hmd_demap hmd_chol hmd_gram hmd_apply

PNR_PARAMS_hmd_ingest = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_wbuf   = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_demap  = NUM_LAYERS=2
PNR_PARAMS_hmd_chol   = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_gram   = NUM_ANT=16 NUM_LAYERS=2
PNR_PARAMS_hmd_apply  = NUM_ANT=16 NUM_LAYERS=2

# Square dies for units with many port bits, in microns
# hmd_ingest needs the room of its 15 sample-buffer macros (about
# 42,000 um2 with their halos) as well as that of its pins.
PNR_DIE_hmd_seq         = 84
PNR_DIE_hmd_egress      = 130
PNR_DIE_hmd_ingest      = 300
PNR_DIE_hmd_demap       = 122
PNR_DIE_hmd_wbuf        = 183
PNR_DIE_hmd_chol        = 710

PNR_UNIT   ?=
PNR_PARAMS ?= $(PNR_PARAMS_$(PNR_UNIT))
PNR_DIE    ?= $(PNR_DIE_$(PNR_UNIT))
PNR_UTIL   ?= $(PNR_UTIL_$(PNR_UNIT))
pnr_tag     = $(PNR_UNIT)$(subst $(space),,$(subst =,,$(addprefix _,$(PNR_PARAMS))))

.PHONY: pnr pnr-unit pnr-synth

ifeq ($(PNR_UNIT),)
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL pnr:$$failed"; exit 1; fi; \
	echo "PASS pnr: $(words $(PNR_UNITS)) units"
else
pnr: pnr-unit
endif

# Run the flow up to FLOW_GOAL in the unit's own folder
define pnr_flow
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f rtl/$(PNR_UNIT).v || { echo "pnr: rtl/$(PNR_UNIT).v not found"; exit 1; }
	@rm -rf $(PNR_DIR)/$(pnr_tag) && mkdir -p $(PNR_DIR)/$(pnr_tag)
	@echo "[pnr $(pnr_tag)] flow started $$(date -u +%H:%M:%S), log in $(PNR_DIR)/$(pnr_tag)/flow.log"
	@start=$$(date +%s); \
	cd $(PNR_DIR)/$(pnr_tag) && env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp TERM=xterm \
	    $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	    WORK_HOME=$(abspath $(PNR_DIR)/$(pnr_tag)) FLOW_VARIANT=base NUM_CORES=$(PNR_CORES) \
	    PNR_ROOT=$(CURDIR) PNR_UNIT=$(PNR_UNIT) PNR_PARAMS="$(PNR_PARAMS)" PNR_DIE=$(PNR_DIE) PNR_UTIL=$(PNR_UTIL) $(1) > flow.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) > runtime.txt; \
	if [ $$status -ne 0 ]; then tail -n 20 flow.log; echo "[pnr $(pnr_tag)] flow failed"; fi
endef

pnr-unit:
	$(call pnr_flow,finish)
	@$(PYTHON) syn/pnr/check_pnr.py --name $(pnr_tag) --unit $(PNR_UNIT) \
	    --work $(PNR_DIR)/$(pnr_tag) --platform asap7 --variant base

pnr-synth:
	$(call pnr_flow,synth)
	@grep -A 12 "^=== $(PNR_UNIT) ===" $(PNR_DIR)/$(pnr_tag)/reports/asap7/$(PNR_UNIT)/base/synth_stat.txt \
	    | grep -E "cells$$" | sed -e 's/^ */[pnr $(pnr_tag)] cells and area: /' \
	    || { echo "FAIL pnr-synth $(pnr_tag)"; exit 1; }
