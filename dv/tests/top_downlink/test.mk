# Random downlink jobs, uplink and downlink jobs interleaved, downlink aborts
# and tag errors across the two directions, held bit-exact to the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_downlink,+test=downlink +seed=71 +verilator+seed+71 +groups=60))
$(eval $(call hmd_top_run,top-downlink-400,top_downlink_400,+test=downlink +seed=72 +verilator+seed+72 +groups=400))

# The same stimulus through the transaction model alone, with NumPy groups
# held to the RZF reference
top_dl_loopback_dir := $(BUILD_DIR)/top_dl_loopback

$(top_dl_loopback_dir)/downlink.groups: dv/scripts/gen_groups.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/scripts/gen_groups.py --preset downlink --count 40 --seed 93 --out $@.part && mv $@.part $@

TESTS += top_dl_loopback

.PHONY: test-top_dl_loopback
test-top_dl_loopback: $(top_dl_loopback_dir)/downlink.groups
	@echo "[top_dl_loopback] building"
	@$(CXX) $(HMD_MODEL_CXXFLAGS) -I$(HARNESS_DIR) -o $(top_dl_loopback_dir)/dl_loopback \
	    dv/tests/top_downlink/dl_loopback.cpp $(HARNESS_DIR)/stimulus.cpp $(HMD_MODEL_SRCS) \
	    > $(top_dl_loopback_dir)/build.log 2>&1 \
	    || { tail -n 40 $(top_dl_loopback_dir)/build.log; echo "FAIL top_dl_loopback (build)"; exit 1; }
	@echo "[top_dl_loopback] running"
	@cd $(top_dl_loopback_dir) && ./dl_loopback +seed=93 +jobs=40 +cases=downlink.groups \
	    && $(PYTHON) $(abspath dv/scripts/rzf_ref.py) downlink.groups --out rzf.ref --tx tx.bin \
	    --limit-db -40 --power-db 0.1 --target "make test-top_dl_loopback" \
	    && echo "PASS top_dl_loopback" || { echo "FAIL top_dl_loopback"; exit 1; }
