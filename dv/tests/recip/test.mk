# Reciprocal unit test

recip_files = rtl/hmd_recip.v dv/checkers/hmd_recip_chk.sv
recip_bench = dv/tests/recip/tb_recip.cpp dv/model/hmd_arith.cpp
recip_flags = -CFLAGS -I$(abspath dv/model)

$(eval $(call hmd_verilator_test,recip,hmd_recip,$(recip_files),$(recip_bench),$(recip_flags),+verilator+seed+71 +seed=71))

# The committed table must be what the generator writes
.PHONY: test-recip-table
test-recip: test-recip-table
test-recip-table:
	@echo "[recip] regenerating the segment table"
	@mkdir -p $(BUILD_DIR)/recip
	@$(PYTHON) dv/scripts/gen_recip_table.py --out $(BUILD_DIR)/recip/hmd_recip_table.vh
	@cmp rtl/hmd_recip_table.vh $(BUILD_DIR)/recip/hmd_recip_table.vh \
	    || { echo "FAIL recip (rtl/hmd_recip_table.vh differs from the generator output)"; exit 1; }
