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
