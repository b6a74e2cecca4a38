# Aborts, port errors and output stalls swept across the overlapped weight
# build, every output beat and completion record against the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_overlap,+test=overlap +seed=111 +verilator+seed+111 +watchdog=20000))
