# Equalized-symbol error of the model against NumPy's double-precision MMSE
# estimate, and uncoded BER curves

include dv/harness/harness.mk

ACCURACY_BIN := $(BUILD_DIR)/top_accuracy/hmd_accuracy

$(ACCURACY_BIN): $(HARNESS_DIR)/accuracy.cpp $(HARNESS_DIR)/stimulus.cpp $(HARNESS_DIR)/stimulus.h \
    $(HMD_MODEL_SRCS) $(wildcard $(HMD_MODEL_DIR)/*.h)
	@echo "[top_accuracy] building the model run"
	@mkdir -p $(@D)
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -o $@ $(HARNESS_DIR)/accuracy.cpp $(HARNESS_DIR)/stimulus.cpp $(HMD_MODEL_SRCS)

#   $(call accuracy_run,NAME,GROUPS,SEED,TARGET)
define accuracy_run
	@mkdir -p $(BUILD_DIR)/$(1)
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/gen_groups.py) --preset accuracy \
	    --count $(2) --seed $(3) --out groups.bin
	@cd $(BUILD_DIR)/$(1) && $(abspath $(ACCURACY_BIN)) groups.bin model.bin
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/mmse_ref.py) groups.bin --out reference.bin \
	    --model model.bin --limit-db -40 --target "$(4)"
	@cd $(BUILD_DIR)/$(1) && $(PYTHON) $(abspath dv/scripts/ber.py) groups.bin reference.bin model.bin \
	    --target "$(4)"
	@echo "PASS $(1)"
endef

TESTS += top_accuracy

.PHONY: test-top_accuracy top-accuracy-2000
test-top_accuracy: $(ACCURACY_BIN)
	$(call accuracy_run,top_accuracy,400,71,make test-top_accuracy)

top-accuracy-2000: $(ACCURACY_BIN)
	$(call accuracy_run,top_accuracy_2000,2000,72,make top-accuracy-2000)
