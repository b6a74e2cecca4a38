# Demapper lane, a block of hmd_demap
# The lane registers its inputs, and its outputs leave its last stage
# through the layer mask, so its ports keep the budgets of the SDC.
PNR_BLOCK_PARENT := hmd_demap
override PNR_UNIT   := hmd_demap_llr
override PNR_PARAMS :=
override PNR_DIE    :=
override PNR_UTIL   :=

# Setup margin of the lane
# The global routing took 48 ps from the partial-product registers of the
# scale multipliers (g_chunk part_reg) after clock-tree synthesis, and its
# repair stopped 3.2 ps short at WC, so both repairs aim 30 ps above zero.
export SETUP_SLACK_MARGIN = 30
include $(PNR_ROOT)/syn/pnr/config.mk
