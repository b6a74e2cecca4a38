# Ingest unit tests

ingest_files = rtl/hmd_ram_sp.v rtl/hmd_skid.v rtl/hmd_ingest_port.v rtl/hmd_ingest_order.v rtl/hmd_ce_gate.v \
    rtl/hmd_sample_buf.v rtl/hmd_ingest.v dv/checkers/hmd_skid_chk.sv dv/checkers/hmd_axis_chk.sv \
    dv/checkers/hmd_ingest_chk.sv dv/checkers/hmd_ingest_port_chk.sv \
    dv/checkers/hmd_sample_buf_chk.sv dv/tests/ingest/tb_ingest.vlt
ingest_bench = dv/tests/ingest/tb_ingest.cpp
ingest_flags = -GNUM_ANT=$(1) -CFLAGS "-DTB_NUM_ANT=$(1)"

$(eval $(call hmd_verilator_test,ingest,hmd_ingest,$(ingest_files),$(ingest_bench),$(call ingest_flags,64),+verilator+seed+61 +seed=61))

# Reduced build whose resource elements still span more than one beat
$(eval $(call hmd_verilator_test,ingest_32,hmd_ingest,$(ingest_files),$(ingest_bench),$(call ingest_flags,32),+verilator+seed+62 +seed=62))
