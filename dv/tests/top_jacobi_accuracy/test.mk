# Equalized-symbol error of the Jacobi mode for K = 1 to 4, against the exact
# mode and against NumPy's double-precision MMSE estimate

include dv/harness/harness.mk

#   $(call jacobi_accuracy_run,NAME,GROUPS,SEED,WEIGHTS)
define jacobi_accuracy_run
	@mkdir -p $(BUILD_DIR)/$(1)
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/gen_groups.py) --preset accuracy \
	    --count $(2) --seed $(3) --out groups.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/mmse_ref.py) groups.bin --out reference.bin \
	    || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(abspath $(HARNESS_BIN)) +verilator+rand+reset+2 +verilator+seed+$(3) \
	    +test=jacobi_accuracy +seed=$(3) +cases=groups.bin +ref=reference.bin +jacobi_weight=$(4) \
	    || { echo "FAIL $(1)"; exit 1; }
	@echo "PASS $(1)"
endef

# Weight 26214 (0.8) is 2 / (0.25 + 2.25), which balances the extreme
# eigenvalues of P^-1 A for an i.i.d. 64x16 channel. At weight 1.0 the
# iteration diverges on such channels, and it is run for comparison.
TESTS += top_jacobi_accuracy

.PHONY: test-top_jacobi_accuracy top-jacobi-accuracy-2000
test-top_jacobi_accuracy: $(HARNESS_BIN)
	$(call jacobi_accuracy_run,top_jacobi_accuracy,24,73,32768$(comma)26214)

top-jacobi-accuracy-2000: $(HARNESS_BIN)
	$(call jacobi_accuracy_run,top_jacobi_accuracy_2000,2000,72,32768$(comma)26214)
