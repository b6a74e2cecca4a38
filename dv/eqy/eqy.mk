# Equivalence proofs of surviving mutants

# M04 takes about 6 minutes, M29 about 4 and M35 about 9 on a loaded
# machine. M35 is proven at 32 antennas and 2 layers under the push rule,
# which its wrapper applies to the taken mask.
EQY          ?= eqy
EQY_CONFIGS  := $(basename $(notdir $(wildcard dv/eqy/M*.eqy)))
EQY_MUTANTS  ?= M04 M35 M29
EQY_TIMEOUT  ?= 3600

.PHONY: eqy $(addprefix eqy-,$(EQY_CONFIGS))
eqy: $(addprefix eqy-,$(EQY_MUTANTS))

# Prove one mutant, any of dv/eqy/M*.eqy (make eqy-M04)
# The mutant is applied to a copy of rtl/, and eqy runs the mutant's
# configuration, in which @GATE@ stands for the copy. A proof passes only when
# eqy proves every partition. A failed, unknown or unfinished proof fails the
# target.
$(addprefix eqy-,$(EQY_CONFIGS)): eqy-%:
	@echo "[eqy $*] proving the mutant equivalent"
	@rm -rf $(BUILD_DIR)/eqy/$* && mkdir -p $(BUILD_DIR)/eqy/$*
	@$(PYTHON) dv/scripts/run_mutants.py --table $(MUTANT_TABLE) --only $* \
	    --apply-to $(BUILD_DIR)/eqy/$* > $(BUILD_DIR)/eqy/$*/apply.log \
	    || { cat $(BUILD_DIR)/eqy/$*/apply.log; echo "FAIL eqy-$* (mutant not applied)"; exit 1; }
	@sed -e 's#@GATE@#$(BUILD_DIR)/eqy/$*#g' dv/eqy/$*.eqy > $(BUILD_DIR)/eqy/$*/$*.eqy
	@timeout $(EQY_TIMEOUT) $(EQY) -j $(BUILD_JOBS) -f -d $(BUILD_DIR)/eqy/$*/run $(BUILD_DIR)/eqy/$*/$*.eqy \
	    > $(BUILD_DIR)/eqy/$*/eqy.log 2>&1; \
	    if test -f $(BUILD_DIR)/eqy/$*/run/PASS; then echo "PASS eqy-$*"; \
	    else tail -n 20 $(BUILD_DIR)/eqy/$*/eqy.log; echo "FAIL eqy-$* (not proven)"; exit 1; fi
