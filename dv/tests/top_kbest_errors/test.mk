# Aborts and tag errors while K-best elements are in the search and while the
# next group's weights are being built

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_kbest_errors,+test=kbest_errors +seed=104 +verilator+seed+104))
