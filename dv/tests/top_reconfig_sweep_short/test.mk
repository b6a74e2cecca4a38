# Apply idle into a 64x16 job and back for the pairs on the sweep's short
# list, whose idle is above the limit

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig_sweep_short,+test=reconfig_sweep_short +seed=94 +verilator+seed+94))
