# Weight build tests

chol_files = rtl/hmd_cmul.v rtl/hmd_add_tree.v rtl/hmd_ram_sp.v rtl/hmd_fifo.v \
    rtl/hmd_gram_round.v rtl/hmd_gram_array.v rtl/hmd_gram_stage.v rtl/hmd_gram_acc.v \
    rtl/hmd_gram_bfp.v rtl/hmd_gram.v rtl/hmd_recip.v rtl/hmd_wbuf_sum.v rtl/hmd_wbuf.v \
    rtl/hmd_chol_sat.v rtl/hmd_chol_lscale.v rtl/hmd_chol_wscale.v rtl/hmd_chol_cmul.v \
    rtl/hmd_chol_store.v rtl/hmd_chol_sort.v rtl/hmd_chol_rows.v rtl/hmd_chol_fact.v rtl/hmd_chol_wout.v rtl/hmd_chol_subst.v rtl/hmd_precode_norm.v rtl/hmd_precode_gain.v rtl/hmd_precode.v \
    rtl/hmd_jacobi_pivot.v rtl/hmd_jacobi_rows.v rtl/hmd_jacobi_build.v rtl/hmd_chol_sched.v rtl/hmd_chol_group.v rtl/hmd_chol_estimate.v rtl/hmd_chol_head.v rtl/hmd_chol_ctrl.v rtl/hmd_chol.v dv/tests/chol/tb_chol_top.v \
    dv/checkers/hmd_gram_chk.sv dv/checkers/hmd_recip_chk.sv dv/checkers/hmd_wbuf_chk.sv \
    dv/checkers/hmd_fifo_chk.sv dv/checkers/hmd_chol_chk.sv \
    dv/checkers/hmd_precode_chk.sv dv/checkers/hmd_jacobi_build_chk.sv
chol_bench = dv/tests/chol/tb_chol.cpp dv/model/hmd_arith.cpp
chol_flags = -GNUM_ANT=$(1) -GNUM_LAYERS=$(2) \
    -CFLAGS "-O1 -DTB_NUM_ANT=$(1) -DTB_NUM_LAYERS=$(2) -I$(abspath dv/model)"

$(eval $(call hmd_verilator_test,chol,tb_chol_top,$(chol_files),$(chol_bench),$(call chol_flags,64,16),+verilator+seed+51 +seed=51))

# Reduced builds, the last two with more than eight chunks a row
$(eval $(call hmd_verilator_test,chol_16x4,tb_chol_top,$(chol_files),$(chol_bench),$(call chol_flags,16,4),+verilator+seed+52 +seed=52))
$(eval $(call hmd_verilator_test,chol_64x8,tb_chol_top,$(chol_files),$(chol_bench),$(call chol_flags,64,8),+verilator+seed+53 +seed=53))
$(eval $(call hmd_verilator_test,chol_32x2,tb_chol_top,$(chol_files),$(chol_bench),$(call chol_flags,32,2),+verilator+seed+54 +seed=54))

# One-cycle resets with a group of each kind in the weight build
$(eval $(call hmd_verilator_test,chol_short_reset,tb_chol_top,$(chol_files),$(chol_bench),$(call chol_flags,16,4),+verilator+seed+55 +seed=55 +short_resets))
