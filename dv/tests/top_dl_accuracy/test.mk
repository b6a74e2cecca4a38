# Precoded TX samples of NumPy downlink groups through hmd_top, against NumPy's
# double-precision RZF precoder, with each layer's delivered power estimated by
# least squares

include dv/harness/harness.mk

#   $(call dl_accuracy_rules,NAME,GROUPS,SEED,TARGET,PRESET)
define dl_accuracy_rules
$(BUILD_DIR)/$(1)_sim/downlink.groups: dv/scripts/gen_groups.py
	@mkdir -p $$(@D)
	@$(PYTHON) dv/scripts/gen_groups.py --preset $(5) --count $(2) --seed $(3) --out $$@.part && mv $$@.part $$@

$(call hmd_top_run,$(1)-sim,$(1)_sim,+test=dl_accuracy +seed=$(3) +verilator+seed+$(3) +cases=downlink.groups,\
    $(BUILD_DIR)/$(1)_sim/downlink.groups)

.PHONY: $(4)
$(4): $(1)-sim
	@cd $(BUILD_DIR)/$(1)_sim && $(PYTHON) $(abspath dv/scripts/rzf_ref.py) downlink.groups --out rzf.ref \
	    --tx tx.bin --limit-db -40 --power-db 0.1 --target "make $(4)" \
	    && echo "PASS $(1)" || { echo "FAIL $(1)"; exit 1; }
endef

TESTS += top_dl_accuracy top_dl_accuracy_64x2

$(eval $(call dl_accuracy_rules,top_dl_accuracy,300,91,test-top_dl_accuracy,downlink))
$(eval $(call dl_accuracy_rules,top_dl_accuracy_2000,2000,92,top-dl-accuracy-2000,downlink))

# Two layers at 64 antennas, 24 dB apart, on every group size
$(eval $(call dl_accuracy_rules,top_dl_accuracy_64x2,240,93,test-top_dl_accuracy_64x2,downlink_64x2))
$(eval $(call dl_accuracy_rules,top_dl_accuracy_64x2_2000,2000,94,top-dl-accuracy-64x2-2000,downlink_64x2))
