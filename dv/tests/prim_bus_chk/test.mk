# Bus checker tests

prim_axis_chk_flags = --prefix Vdut -GDATA_W=32 -GUSER_W=8 -GKEEP_W=4

$(eval $(call hmd_verilator_test,prim_axis_chk,hmd_axis_chk,dv/checkers/hmd_axis_chk.sv,dv/tests/prim_bus_chk/tb_axis_chk.cpp,$(prim_axis_chk_flags),+verilator+seed+61 +seed=61))
$(eval $(call hmd_verilator_test,prim_axil_chk,hmd_axil_chk,dv/checkers/hmd_axil_chk.sv,dv/tests/prim_bus_chk/tb_axil_chk.cpp,--prefix Vdut,+verilator+seed+62 +seed=62))
