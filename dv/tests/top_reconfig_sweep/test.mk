# Apply idle into a 64x16 job and back, in each direction and mode, for the
# pairs of the sweep's table that are not on its short list

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig_sweep,+test=reconfig_sweep +seed=93 +verilator+seed+93))
