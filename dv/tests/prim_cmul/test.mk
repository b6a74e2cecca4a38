# Complex multiplier tests

prim_cmul_flags = --prefix Vdut -GA_WIDTH=$(1) -GB_WIDTH=$(2) -CFLAGS "-DTB_A_WIDTH=$(1) -DTB_B_WIDTH=$(2)"

$(eval $(call hmd_verilator_test,prim_cmul_16x16,hmd_cmul,rtl/hmd_cmul.v,dv/tests/prim_cmul/tb_cmul.cpp,$(call prim_cmul_flags,16,16),+verilator+seed+31 +seed=31))
$(eval $(call hmd_verilator_test,prim_cmul_18x12,hmd_cmul,rtl/hmd_cmul.v,dv/tests/prim_cmul/tb_cmul.cpp,$(call prim_cmul_flags,18,12),+verilator+seed+32 +seed=32))
$(eval $(call hmd_verilator_test,prim_cmul_3x5,hmd_cmul,rtl/hmd_cmul.v,dv/tests/prim_cmul/tb_cmul.cpp,$(call prim_cmul_flags,3,5),+verilator+seed+33 +seed=33))
