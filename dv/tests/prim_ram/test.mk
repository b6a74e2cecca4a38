# RAM wrapper tests

prim_ram_flags = --prefix Vdut -GDEPTH=$(1) -GWIDTH=$(2) -CFLAGS "-DTB_DEPTH=$(1) -DTB_WIDTH=$(2) $(3)"
prim_ram_bench = dv/tests/prim_ram/tb_ram.cpp

$(eval $(call hmd_verilator_test,prim_ram_sp_24x16,hmd_ram_sp,rtl/hmd_ram_sp.v,$(prim_ram_bench),$(call prim_ram_flags,24,16,-DTB_SINGLE_PORT),+verilator+seed+51 +seed=51))
$(eval $(call hmd_verilator_test,prim_ram_sp_64x40,hmd_ram_sp,rtl/hmd_ram_sp.v,$(prim_ram_bench),$(call prim_ram_flags,64,40,-DTB_SINGLE_PORT),+verilator+seed+52 +seed=52))
$(eval $(call hmd_verilator_test,prim_ram_1r1w_24x16,hmd_ram_1r1w,rtl/hmd_ram_1r1w.v,$(prim_ram_bench),$(call prim_ram_flags,24,16),+verilator+seed+53 +seed=53))
$(eval $(call hmd_verilator_test,prim_ram_1r1w_32x64,hmd_ram_1r1w,rtl/hmd_ram_1r1w.v,$(prim_ram_bench),$(call prim_ram_flags,32,64),+verilator+seed+54 +seed=54))
