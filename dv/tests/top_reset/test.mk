# Reset in the middle of traffic and an access in the first cycle after it

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reset,+test=reset +seed=61 +verilator+seed+61))
