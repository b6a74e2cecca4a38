# Arithmetic model self-test

include dv/model/model.mk

$(eval $(call hmd_model_test,model_arith,dv/tests/model_arith/test_arith.cpp,))

# Pivot residue of copied columns at zero regularization, and the smallest
# pivot ratio of the 2,000 accuracy groups
model_residue_dir := $(BUILD_DIR)/model_residue

$(model_residue_dir)/accuracy.groups: dv/scripts/gen_groups.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/gen_groups.py --preset accuracy --count 2000 --seed 72 --out $@.part && mv $@.part $@

TESTS += model_residue

.PHONY: test-model_residue
test-model_residue: $(model_residue_dir)/accuracy.groups
	@echo "[model_residue] building"
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -Idv/harness -o $(model_residue_dir)/residue dv/tests/model_arith/residue.cpp \
	    dv/harness/stimulus.cpp $(HMD_MODEL_SRCS) > $(model_residue_dir)/build.log 2>&1 \
	    || { tail -n 40 $(model_residue_dir)/build.log; echo "FAIL model_residue (build)"; exit 1; }
	@echo "[model_residue] running"
	@cd $(model_residue_dir) && ./residue accuracy.groups && echo "PASS model_residue" \
	    || { echo "FAIL model_residue"; exit 1; }

# Downlink output of the model against NumPy's RZF precoder, and the delivered
# power of each layer estimated from the output
model_precode_dir := $(BUILD_DIR)/model_precode

TESTS += model_precode

.PHONY: test-model_precode
test-model_precode:
	@echo "[model_precode] building"
	@mkdir -p $(model_precode_dir)
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -o $(model_precode_dir)/precode_run dv/tests/model_arith/precode_run.cpp \
	    $(HMD_MODEL_SRCS) > $(model_precode_dir)/build.log 2>&1 \
	    || { tail -n 40 $(model_precode_dir)/build.log; echo "FAIL model_precode (build)"; exit 1; }
	@cd $(model_precode_dir) && $(PYTHON) $(abspath dv/scripts/gen_groups.py) --preset downlink --count 100 \
	    --seed 81 --out downlink.groups
	@cd $(model_precode_dir) && ./precode_run downlink.groups tx.bin
	@cd $(model_precode_dir) && $(PYTHON) $(abspath dv/scripts/rzf_ref.py) downlink.groups --out reference.bin \
	    --tx tx.bin --limit-db -40 --power-db 0.1 --target "make test-model_precode" \
	    && echo "PASS model_precode" || { echo "FAIL model_precode"; exit 1; }
