# W slot buffer tests

wbuf_files = rtl/hmd_wbuf_sum.v rtl/hmd_wbuf.v dv/checkers/hmd_wbuf_chk.sv
wbuf_bench = dv/tests/wbuf/tb_wbuf.cpp
wbuf_flags = -GNUM_ANT=$(1) -GNUM_LAYERS=$(2) -CFLAGS "-DTB_NUM_ANT=$(1) -DTB_NUM_LAYERS=$(2)"

$(eval $(call hmd_verilator_test,wbuf,hmd_wbuf,$(wbuf_files),$(wbuf_bench),$(call wbuf_flags,64,16),+verilator+seed+81 +seed=81))
$(eval $(call hmd_verilator_test,wbuf_reduced,hmd_wbuf,$(wbuf_files),$(wbuf_bench),$(call wbuf_flags,16,4),+verilator+seed+82 +seed=82))
