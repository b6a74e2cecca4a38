# K-best search tests

kbest_prims = rtl/hmd_ram_1r1w.v rtl/hmd_add_tree.v rtl/hmd_round_sat.v rtl/hmd_demap_mul.v
kbest_files = $(kbest_prims) rtl/hmd_kbest_child_target.v rtl/hmd_kbest_child.v rtl/hmd_kbest_sel.v \
    rtl/hmd_kbest_operands.v rtl/hmd_kbest_level.v rtl/hmd_kbest_rec.v \
    rtl/hmd_kbest_llr_est.v rtl/hmd_kbest_llr_lane.v rtl/hmd_kbest_llr.v rtl/hmd_kbest.v dv/checkers/hmd_kbest_chk.sv \
    dv/checkers/hmd_kbest_child_chk.sv
kbest_list_files = $(kbest_prims) rtl/hmd_kbest_rec.v rtl/hmd_kbest_llr_est.v rtl/hmd_kbest_llr_lane.v rtl/hmd_kbest_llr.v \
    dv/tests/kbest/tb_kbest_list_top.v
kbest_bench = dv/tests/kbest/tb_kbest.cpp dv/model/hmd_arith.cpp
kbest_search_budget = 186
kbest_flags = -GNUM_LAYERS=$(1) -CFLAGS "-O1 -DTB_NUM_LAYERS=$(1) -DTB_GROUPS=$(2) -DTB_SEARCH_BUDGET=$(kbest_search_budget) $(3) -I$(abspath dv/model)"

# The whole search on the apply outputs of the model
$(eval $(call hmd_verilator_test,kbest,hmd_kbest,$(kbest_files),$(kbest_bench),$(call kbest_flags,16,400,),+verilator+seed+91 +seed=91))
$(eval $(call hmd_verilator_test,kbest_reduced,hmd_kbest,$(kbest_files),$(kbest_bench),$(call kbest_flags,4,200,),+verilator+seed+92 +seed=92))

# The record loader and the LLR stage on the model's final lists
$(eval $(call hmd_verilator_test,kbest_list,tb_kbest_list_top,$(kbest_list_files),$(kbest_bench),$(call kbest_flags,16,400,-DTB_LIST),+verilator+seed+93 +seed=93))
