# Adder tree tests

prim_add_tree_flags = --prefix Vdut -GN=$(1) -GWIDTH=$(2) -CFLAGS "-DTB_N=$(1) -DTB_WIDTH=$(2)"
prim_add_tree_bench = dv/tests/prim_add_tree/tb_add_tree.cpp

$(eval $(call hmd_verilator_test,prim_add_tree_n1,hmd_add_tree,rtl/hmd_add_tree.v,$(prim_add_tree_bench),$(call prim_add_tree_flags,1,8),+verilator+seed+41 +seed=41))
$(eval $(call hmd_verilator_test,prim_add_tree_n3,hmd_add_tree,rtl/hmd_add_tree.v,$(prim_add_tree_bench),$(call prim_add_tree_flags,3,16),+verilator+seed+42 +seed=42))
$(eval $(call hmd_verilator_test,prim_add_tree_n5,hmd_add_tree,rtl/hmd_add_tree.v,$(prim_add_tree_bench),$(call prim_add_tree_flags,5,12),+verilator+seed+43 +seed=43))
$(eval $(call hmd_verilator_test,prim_add_tree_n13,hmd_add_tree,rtl/hmd_add_tree.v,$(prim_add_tree_bench),$(call prim_add_tree_flags,13,33),+verilator+seed+44 +seed=44))
$(eval $(call hmd_verilator_test,prim_add_tree_n16,hmd_add_tree,rtl/hmd_add_tree.v,$(prim_add_tree_bench),$(call prim_add_tree_flags,16,20),+verilator+seed+45 +seed=45))
