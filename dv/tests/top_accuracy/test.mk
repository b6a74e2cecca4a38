# Equalized-symbol error of the LLR port's output against NumPy's
# double-precision MMSE estimate, and uncoded BER of its LLR hard decisions

include dv/harness/harness.mk

#   $(call accuracy_run,NAME,GROUPS,SEED,TARGET)
define accuracy_run
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/port.bin
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/gen_groups.py) --preset accuracy \
	    --count $(2) --seed $(3) --out groups.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/mmse_ref.py) groups.bin --out reference.bin \
	    || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(abspath $(HARNESS_BIN)) +verilator+rand+reset+2 +verilator+seed+$(3) \
	    +test=accuracy +seed=$(3) +cases=groups.bin +ref=reference.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/mmse_ref.py) groups.bin --out reference.bin \
	    --model port.bin --source "the LLR port" --limit-db -40 --target "$(4)" || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/ber.py) groups.bin reference.bin port.bin \
	    --source "the LLR port" --target "$(4)" || { echo "FAIL $(1)"; exit 1; }
	@echo "PASS $(1)"
endef

TESTS += top_accuracy

.PHONY: test-top_accuracy top-accuracy-2000
test-top_accuracy: $(HARNESS_BIN)
	$(call accuracy_run,top_accuracy,200,71,make test-top_accuracy)

top-accuracy-2000: $(HARNESS_BIN)
	$(call accuracy_run,top_accuracy_2000,2000,72,make top-accuracy-2000)
