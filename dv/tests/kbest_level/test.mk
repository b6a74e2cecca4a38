# K-best level test

kbest_level_files = rtl/hmd_add_tree.v rtl/hmd_ram_1r1w.v rtl/hmd_kbest_child_target.v \
    rtl/hmd_kbest_child.v rtl/hmd_kbest_sel.v rtl/hmd_kbest_operands.v rtl/hmd_kbest_level.v \
    dv/tests/kbest_level/tb_kbest_level_top.v dv/checkers/hmd_kbest_level_chk.sv \
    dv/checkers/hmd_kbest_sel_chk.sv dv/checkers/hmd_kbest_child_chk.sv
kbest_level_bench = dv/tests/kbest_level/tb_kbest_level.cpp dv/model/hmd_arith.cpp
kbest_level_flags = -CFLAGS "-O1 -I$(abspath dv/model)"

$(eval $(call hmd_verilator_test,kbest_level,tb_kbest_level_top,$(kbest_level_files),$(kbest_level_bench),$(kbest_level_flags),+verilator+seed+81 +seed=81))
