# Control unit tests: registers, sequencer and statistics with stand-ins for
# the datapath handshakes

control_files = rtl/hmd_fifo.v rtl/hmd_axil.v rtl/hmd_push_check.v rtl/hmd_queue.v \
    rtl/hmd_regs.v rtl/hmd_seq.v rtl/hmd_stats.v dv/tests/control/hmd_control_tb.v \
    dv/checkers/hmd_fifo_chk.sv dv/checkers/hmd_axil_chk.sv dv/checkers/hmd_regs_chk.sv \
    dv/checkers/hmd_seq_chk.sv
control_bench = dv/tests/control/tb_control.cpp
control_flags = -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -GNUM_ANT=$(1) -GNUM_LAYERS=$(2) -GJACOBI_BUILT=$(3) \
    -GKBEST_BUILT=$(4) -CFLAGS "-DNUM_ANT=$(1) -DNUM_LAYERS=$(2) -DJACOBI_BUILT=$(3) -DKBEST_BUILT=$(4)"

# control_built lifts the Jacobi refusal at 32 antennas and 8 layers, so that
# the mask range and the priorities behind NOT_BUILT run as well, and
# control_kbest lifts both refusals at 64 antennas and 16 layers, so that the
# K-best reasons run and K-best jobs pass through the sequencer.
$(eval $(call hmd_verilator_test,control,hmd_control_tb,$(control_files),$(control_bench),$(call control_flags,64,16,0,0),+verilator+seed+21 +seed=21))
$(eval $(call hmd_verilator_test,control_built,hmd_control_tb,$(control_files),$(control_bench),$(call control_flags,32,8,1,0),+verilator+seed+22 +seed=22))
$(eval $(call hmd_verilator_test,control_kbest,hmd_control_tb,$(control_files),$(control_bench),$(call control_flags,64,16,1,1),+verilator+seed+23 +seed=23))

# Proof of the sequencer with the banks at 4 antennas and 2 layers, its tasks
# in parallel. Every task of the .sby file must end in PASS.
TESTS += formal_seq
STEP_formal_seq := :cores=3:mem=2
FORMAL_SEQ_DIR   = $(abspath $(BUILD_DIR))/formal_seq
FORMAL_SEQ_TASKS = $(shell sed -n '/^\[tasks\]/,/^\[options\]/{/^[a-z]/p}' dv/formal/hmd_seq.sby)

.PHONY: test-formal_seq
test-formal_seq:
	@echo "[formal_seq] proving tasks $(FORMAL_SEQ_TASKS)"
	@rm -rf $(FORMAL_SEQ_DIR) && mkdir -p $(FORMAL_SEQ_DIR)
	@cd dv/formal && sby -f -j $(BUILD_JOBS) --prefix $(FORMAL_SEQ_DIR)/run hmd_seq.sby \
	    > $(FORMAL_SEQ_DIR)/sby.log 2>&1; \
	    failed=; for task in $(FORMAL_SEQ_TASKS); do \
	        grep -q "^PASS" $(FORMAL_SEQ_DIR)/run_$$task/status 2>/dev/null || failed="$$failed $$task"; \
	    done; \
	    if test -z "$$failed" && test -n "$(FORMAL_SEQ_TASKS)"; then grep "DONE" $(FORMAL_SEQ_DIR)/sby.log; \
	        echo "PASS formal_seq"; \
	    else tail -n 20 $(FORMAL_SEQ_DIR)/sby.log; echo "FAIL formal_seq (not proven:$$failed)"; exit 1; fi
