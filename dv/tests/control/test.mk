# Control unit tests: registers, sequencer and statistics with stand-ins for
# the datapath handshakes

control_files = rtl/hmd_fifo.v rtl/hmd_axil.v rtl/hmd_push_check.v rtl/hmd_queue.v \
    rtl/hmd_regs.v rtl/hmd_seq.v rtl/hmd_stats.v dv/tests/control/hmd_control_tb.v \
    dv/checkers/hmd_fifo_chk.sv dv/checkers/hmd_axil_chk.sv dv/checkers/hmd_regs_chk.sv \
    dv/checkers/hmd_seq_chk.sv
control_bench = dv/tests/control/tb_control.cpp
control_flags = -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" -GNUM_ANT=$(1) -GNUM_LAYERS=$(2) -GJACOBI_BUILT=$(3) \
    -CFLAGS "-DNUM_ANT=$(1) -DNUM_LAYERS=$(2) -DJACOBI_BUILT=$(3)"

# control_built lifts the Jacobi refusal at 32 antennas and 8 layers, so that
# the mask range and the priorities behind NOT_BUILT run as well.
$(eval $(call hmd_verilator_test,control,hmd_control_tb,$(control_files),$(control_bench),$(call control_flags,64,16,0),+verilator+seed+21 +seed=21))
$(eval $(call hmd_verilator_test,control_built,hmd_control_tb,$(control_files),$(control_bench),$(call control_flags,32,8,1),+verilator+seed+22 +seed=22))

# Proof of the sequencer with the banks at 4 antennas and 2 layers
TESTS += formal_seq

.PHONY: test-formal_seq
test-formal_seq:
	@echo "[formal_seq] proving"
	@mkdir -p $(BUILD_DIR)/formal_seq
	@cd dv/formal && sby -f -d $(abspath $(BUILD_DIR))/formal_seq/run hmd_seq.sby \
	    > $(abspath $(BUILD_DIR))/formal_seq/sby.log 2>&1 \
	    && grep -q "DONE (PASS" $(abspath $(BUILD_DIR))/formal_seq/sby.log \
	    && echo "PASS formal_seq" \
	    || { tail -n 20 $(abspath $(BUILD_DIR))/formal_seq/sby.log; echo "FAIL formal_seq"; exit 1; }
