# Random downlink jobs, uplink and downlink jobs interleaved, downlink aborts
# and tag errors across the two directions, held bit-exact to the model

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_downlink,+test=downlink +seed=71 +verilator+seed+71 +groups=60))
$(eval $(call hmd_top_run,top-downlink-400,top_downlink_400,+test=downlink +seed=72 +verilator+seed+72 +groups=400))
