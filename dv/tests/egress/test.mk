# Egress unit test: both output ports under backpressure, the order of exact
# and K-best elements, end-of-job beats and statistics, with stand-ins for
# apply, the demapper, the search and the sequencer

egress_files = rtl/hmd_ram_1r1w.v rtl/hmd_skid.v rtl/hmd_egress.v dv/checkers/hmd_skid_chk.sv \
    dv/checkers/hmd_axis_chk.sv dv/checkers/hmd_egress_chk.sv
egress_bench = dv/tests/egress/tb_egress.cpp

$(eval $(call hmd_verilator_test,egress,hmd_egress,$(egress_files),$(egress_bench),,+verilator+seed+71 +seed=71))
