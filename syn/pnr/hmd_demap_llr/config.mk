# Demapper lane, a block of hmd_demap
# The lane registers its inputs, and its outputs leave its last stage
# through the layer mask, so its ports keep the budgets of the SDC.
PNR_BLOCK_PARENT := hmd_demap
override PNR_UNIT   := hmd_demap_llr
override PNR_PARAMS :=
override PNR_DIE    :=
override PNR_UTIL   :=
include $(PNR_ROOT)/syn/pnr/config.mk
