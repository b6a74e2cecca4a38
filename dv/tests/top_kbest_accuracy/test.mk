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

# The reference model's K-best LLRs of the same groups, held to the same limits
include dv/model/model.mk

model_kbest_accuracy_dir := $(BUILD_DIR)/model_kbest_accuracy

TESTS += model_kbest_accuracy

.PHONY: test-model_kbest_accuracy
test-model_kbest_accuracy:
	@echo "[model_kbest_accuracy] building"
	@mkdir -p $(model_kbest_accuracy_dir)
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -Idv/harness -o $(model_kbest_accuracy_dir)/model_run \
	    dv/tests/top_kbest_accuracy/model_run.cpp dv/harness/stimulus.cpp $(HMD_MODEL_SRCS) \
	    > $(model_kbest_accuracy_dir)/build.log 2>&1 \
	    || { tail -n 40 $(model_kbest_accuracy_dir)/build.log; echo "FAIL model_kbest_accuracy (build)"; exit 1; }
	@echo "[model_kbest_accuracy] running"
	@cd $(model_kbest_accuracy_dir) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --write 300 --seed 111 \
	    --out groups.bin || { echo "FAIL model_kbest_accuracy"; exit 1; }
	@cd $(model_kbest_accuracy_dir) && ./model_run groups.bin port.bin || { echo "FAIL model_kbest_accuracy"; exit 1; }
	@cd $(model_kbest_accuracy_dir) && $(PYTHON) $(abspath dv/scripts/kbest_accuracy.py) --compare groups.bin \
	    port.bin --target "make test-model_kbest_accuracy" && echo "PASS model_kbest_accuracy" \
	    || { echo "FAIL model_kbest_accuracy"; exit 1; }
