# LLR-sign BER of the K-best mode against double-precision K-best and MMSE at
# 8x8, and LLR signs and error against exhaustive max-log ML at four layers

include dv/harness/harness.mk

#   $(call kbest_accuracy_run,NAME,GROUPS,SEED,TARGET,OPTIONS)
#
# The run of 2,000 groups holds the 8x8 bit error rates to their limits. At
# 300 groups a bin's error count can rest on one or two ill-conditioned
# groups, so the CI size prints them and holds the signs to max-log ML.
define kbest_accuracy_run
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $(BUILD_DIR)/$(1)/port.bin
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --write $(2) --seed $(3) \
	    --out groups.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(abspath $(HARNESS_BIN)) +verilator+rand+reset+2 +verilator+seed+$(3) \
	    +test=kbest_accuracy +seed=$(3) +cases=groups.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --compare groups.bin port.bin \
	    --target "$(4)" $(5) || { echo "FAIL $(1)"; exit 1; }
	@echo "PASS $(1)"
endef

TESTS += top_kbest_accuracy

.PHONY: test-top_kbest_accuracy top-kbest-accuracy-2000
test-top_kbest_accuracy: $(HARNESS_BIN)
	$(call kbest_accuracy_run,top_kbest_accuracy,300,111,make test-top_kbest_accuracy)

top-kbest-accuracy-2000: $(HARNESS_BIN)
	$(call kbest_accuracy_run,top_kbest_accuracy_2000,2000,112,make top-kbest-accuracy-2000,--ber-limits)

# The reference model's K-best LLRs of the same groups, held to the same limits
include dv/model/model.mk

#   $(call model_kbest_accuracy_run,NAME,GROUPS,SEED,TARGET,OPTIONS)
define model_kbest_accuracy_run
	@echo "[$(1)] building"
	@mkdir -p $(BUILD_DIR)/$(1)
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -Idv/harness -o $(BUILD_DIR)/$(1)/model_run \
	    dv/tests/top_kbest_accuracy/model_run.cpp dv/harness/stimulus.cpp $(HMD_MODEL_SRCS) \
	    > $(BUILD_DIR)/$(1)/build.log 2>&1 \
	    || { tail -n 40 $(BUILD_DIR)/$(1)/build.log; echo "FAIL $(1) (build)"; exit 1; }
	@echo "[$(1)] running"
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --write $(2) --seed $(3) \
	    --out groups.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && ./model_run groups.bin port.bin || { echo "FAIL $(1)"; exit 1; }
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --compare groups.bin \
	    port.bin --target "$(4)" $(5) && echo "PASS $(1)" || { echo "FAIL $(1)"; exit 1; }
endef

TESTS += model_kbest_accuracy

.PHONY: test-model_kbest_accuracy model-kbest-accuracy-2000
test-model_kbest_accuracy:
	$(call model_kbest_accuracy_run,model_kbest_accuracy,300,111,make test-model_kbest_accuracy)

model-kbest-accuracy-2000:
	$(call model_kbest_accuracy_run,model_kbest_accuracy_2000,2000,112,make model-kbest-accuracy-2000,--ber-limits)
