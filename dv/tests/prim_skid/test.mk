# Skid buffer tests

prim_skid_files = rtl/hmd_skid.v dv/checkers/hmd_skid_chk.sv
prim_skid_flags = --prefix Vdut -GWIDTH=$(1) -CFLAGS "-DTB_DEPTH=2 -DTB_WIDTH=$(1)"
prim_skid_bench = dv/tests/prim_common/tb_stream.cpp

$(eval $(call hmd_verilator_test,prim_skid_w1,hmd_skid,$(prim_skid_files),$(prim_skid_bench),$(call prim_skid_flags,1),+verilator+seed+21 +seed=21))
$(eval $(call hmd_verilator_test,prim_skid_w40,hmd_skid,$(prim_skid_files),$(prim_skid_bench),$(call prim_skid_flags,40),+verilator+seed+22 +seed=22))
