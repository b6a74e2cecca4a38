# FIFO tests

prim_fifo_files = rtl/hmd_fifo.v dv/checkers/hmd_fifo_chk.sv
prim_fifo_flags = --prefix Vdut -GDEPTH=$(1) -GWIDTH=$(2) -CFLAGS "-DTB_DEPTH=$(1) -DTB_WIDTH=$(2) -DTB_HAS_LEVEL"
prim_fifo_bench = dv/tests/prim_common/tb_stream.cpp

$(eval $(call hmd_verilator_test,prim_fifo_d2,hmd_fifo,$(prim_fifo_files),$(prim_fifo_bench),$(call prim_fifo_flags,2,8),+verilator+seed+11 +seed=11))
$(eval $(call hmd_verilator_test,prim_fifo_d5,hmd_fifo,$(prim_fifo_files),$(prim_fifo_bench),$(call prim_fifo_flags,5,13),+verilator+seed+12 +seed=12))
$(eval $(call hmd_verilator_test,prim_fifo_d16,hmd_fifo,$(prim_fifo_files),$(prim_fifo_bench),$(call prim_fifo_flags,16,64),+verilator+seed+13 +seed=13))
