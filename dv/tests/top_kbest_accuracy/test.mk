# LLR-sign BER of the K-best mode against double-precision K-best and MMSE at
# 8x8, and LLR signs and error against exhaustive max-log ML at four layers

include dv/harness/harness.mk

#   $(call kbest_accuracy_run,NAME,GROUPS,SEED,TARGET)
define kbest_accuracy_run
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/port.bin
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --write $(2) --seed $(3) \
	    --out groups.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(abspath $(HARNESS_BIN)) +verilator+rand+reset+2 +verilator+seed+$(3) \
	    +test=kbest_accuracy +seed=$(3) +cases=groups.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --compare groups.bin port.bin \
	    --target "$(4)" || { echo "FAIL $(1)"; exit 1; }
	@echo "PASS $(1)"
endef

TESTS += top_kbest_accuracy

.PHONY: test-top_kbest_accuracy top-kbest-accuracy-2000
test-top_kbest_accuracy: $(HARNESS_BIN)
	$(call kbest_accuracy_run,top_kbest_accuracy,300,111,make test-top_kbest_accuracy)

top-kbest-accuracy-2000: $(HARNESS_BIN)
	$(call kbest_accuracy_run,top_kbest_accuracy_2000,2000,112,make top-kbest-accuracy-2000)
