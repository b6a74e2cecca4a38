# Apply, demapper and egress, with the W slots and the reciprocal unit

apply_out_files = rtl/hmd_cmul.v rtl/hmd_add_tree.v rtl/hmd_fifo.v rtl/hmd_skid.v rtl/hmd_ram_1r1w.v \
    rtl/hmd_round_sat.v rtl/hmd_demap_mul.v rtl/hmd_recip.v rtl/hmd_wbuf_sum.v rtl/hmd_wbuf.v rtl/hmd_apply_array.v rtl/hmd_jacobi.v \
    rtl/hmd_apply_record.v rtl/hmd_apply_reserve.v rtl/hmd_apply_release.v rtl/hmd_apply_issue.v \
    rtl/hmd_apply_pace.v rtl/hmd_apply_credit.v rtl/hmd_apply_result.v rtl/hmd_apply.v \
    rtl/hmd_demap_param.v rtl/hmd_demap_llr.v rtl/hmd_demap.v rtl/hmd_egress.v \
    dv/checkers/hmd_axis_chk.sv dv/checkers/hmd_fifo_chk.sv dv/checkers/hmd_skid_chk.sv \
    dv/checkers/hmd_recip_chk.sv dv/checkers/hmd_wbuf_chk.sv dv/checkers/hmd_apply_chk.sv \
    dv/checkers/hmd_demap_chk.sv dv/checkers/hmd_egress_chk.sv dv/tests/apply_out/tb_apply_out.sv
apply_out_bench = dv/tests/apply_out/tb_apply_out.cpp dv/model/hmd_arith.cpp
apply_out_flags = -GNUM_ANT=$(1) -GNUM_LAYERS=$(2) \
    -CFLAGS "-DTB_NUM_ANT=$(1) -DTB_NUM_LAYERS=$(2) -I$(abspath dv/model)"

$(eval $(call hmd_verilator_test,apply_out,tb_apply_out,$(apply_out_files),$(apply_out_bench),$(call apply_out_flags,64,16),+verilator+seed+51 +seed=51))
$(eval $(call hmd_verilator_test,apply_out_16x4,tb_apply_out,$(apply_out_files),$(apply_out_bench),$(call apply_out_flags,16,4),+verilator+seed+52 +seed=52))
$(eval $(call hmd_verilator_test,apply_out_cost,tb_apply_out,$(apply_out_files),$(apply_out_bench),$(call apply_out_flags,64,16),+verilator+seed+53 +seed=53 +cost))
$(eval $(call hmd_verilator_test,apply_out_deep,tb_apply_out,$(apply_out_files),$(apply_out_bench),$(call apply_out_flags,16,4) -GOUT_DEPTH=128,+verilator+seed+54 +seed=54))
