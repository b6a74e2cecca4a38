# K-best model self-test

include dv/model/model.mk

$(eval $(call hmd_model_test,model_kbest,dv/tests/model_kbest/test_kbest.cpp,))

# K-best jobs in the transaction model
$(eval $(call hmd_model_test,model_kbest_txn,dv/tests/model_kbest/test_kbest_txn.cpp dv/tests/model_txn/txn_bench.cpp,))

# The stand-alone K-best run on groups written by NumPy, checked by the bit
# error rate of its LLR signs
model_kbest_run_dir := $(BUILD_DIR)/model_kbest_run

TESTS += model_kbest_run

.PHONY: test-model_kbest_run
test-model_kbest_run: $(KBEST_RUN)
	@echo "[model_kbest_run] writing groups"
	@mkdir -p $(model_kbest_run_dir)
	@$(PYTHON) dv/tests/model_kbest/kbest_groups.py write --seed 64 --out $(model_kbest_run_dir)/kbest.groups
	@echo "[model_kbest_run] running"
	@$(KBEST_RUN) $(model_kbest_run_dir)/kbest.groups $(model_kbest_run_dir)/kbest.llrs
	@$(PYTHON) dv/tests/model_kbest/kbest_groups.py check $(model_kbest_run_dir)/kbest.groups \
	    $(model_kbest_run_dir)/kbest.llrs && echo "PASS model_kbest_run" || { echo "FAIL model_kbest_run"; exit 1; }
