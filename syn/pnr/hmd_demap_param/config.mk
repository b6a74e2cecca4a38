# Group parameter step, a block of hmd_demap
# Every port of the step is a port of hmd_demap, so the block keeps the
# budgets that the SDC gives the unit.
PNR_BLOCK_PARENT := hmd_demap
override PNR_UNIT   := hmd_demap_param
override PNR_PARAMS :=
override PNR_DIE    :=
override PNR_UTIL   :=

# Setup margin of the step
# As in the lane, the global routing took 54 ps from the partial-product
# registers of the multipliers (g_chunk part_reg) after clock-tree
# synthesis, and its repair stopped 0.5 ps short at WC, so both repairs aim
# 30 ps above zero.
export SETUP_SLACK_MARGIN = 30
include $(PNR_ROOT)/syn/pnr/config.mk
