# Random sequences of uplink exact, uplink Jacobi and downlink jobs with
# aborts, port errors on every input port, window closes and refused pushes,
# every output beat and completion record against the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_mix,+test=mix +seed=81 +verilator+seed+81 +sequences=24))

# Every sequence in a process of its own, so that one failure does not stop
# the rest
top_mix_200_dir := $(BUILD_DIR)/top_mix_200

.PHONY: top-mix-200
top-mix-200: $(HARNESS_BIN)
	@mkdir -p $(top_mix_200_dir)
	@echo "[top_mix_200] running"
	@cd $(top_mix_200_dir) && failed=""; \
	for sequence in $$(seq 0 199); do \
	    $(abspath $(HARNESS_BIN)) +verilator+rand+reset+2 +verilator+seed+82 +test=mix +seed=82 \
	        +sequence=$$sequence > sequence_$$sequence.log 2>&1 || failed="$$failed $$sequence"; \
	    grep -h -e "^\[mix\] sequence $$sequence [pF]" -e "^ERROR" sequence_$$sequence.log | head -n 4; \
	done; \
	echo "top-mix-200: $$(( 200 - $$(echo $$failed | wc -w) )) of 200 sequences passed (make top-mix-200)"; \
	if [ -n "$$failed" ]; then echo "failing sequences:$$failed"; echo "FAIL top_mix_200"; exit 1; fi; \
	echo "PASS top_mix_200"
