# Group parameter step, a block of hmd_demap
# Every port of the step is a port of hmd_demap, so the block keeps the
# budgets that the SDC gives the unit.
PNR_BLOCK_PARENT := hmd_demap
override PNR_UNIT   := hmd_demap_param
override PNR_PARAMS :=
override PNR_DIE    :=
override PNR_UTIL   :=
include $(PNR_ROOT)/syn/pnr/config.mk
