# Gram unit tests

gram_files = rtl/hmd_cmul.v rtl/hmd_add_tree.v rtl/hmd_ram_sp.v rtl/hmd_gram_round.v \
    rtl/hmd_gram_array.v rtl/hmd_gram_stage.v rtl/hmd_gram_acc.v rtl/hmd_gram_bfp.v \
    rtl/hmd_gram.v dv/checkers/hmd_gram_chk.sv
gram_bench = dv/tests/gram/tb_gram.cpp dv/model/hmd_arith.cpp
gram_flags = -GNUM_ANT=$(1) -GNUM_LAYERS=$(2) \
    -CFLAGS "-DTB_NUM_ANT=$(1) -DTB_NUM_LAYERS=$(2) -I$(abspath dv/model)"

# Full build and two reduced builds, each against the reference model
$(eval $(call hmd_verilator_test,gram,hmd_gram,$(gram_files),$(gram_bench),$(call gram_flags,64,16),+verilator+seed+41 +seed=41))
$(eval $(call hmd_verilator_test,gram_32x8,hmd_gram,$(gram_files),$(gram_bench),$(call gram_flags,32,8),+verilator+seed+42 +seed=42))
$(eval $(call hmd_verilator_test,gram_16x2,hmd_gram,$(gram_files),$(gram_bench),$(call gram_flags,16,2),+verilator+seed+43 +seed=43))
