# Apply idle from every antenna count and group size into a 64x16 job and
# back, in each direction and mode. The test draws a few of the pairs whose
# outgoing group applies for at least the 64x16 weight build, and
# `make top-reconfig-sweep-full` runs all of them.

include dv/harness/harness.mk

$(eval $(call hmd_top_test,top_reconfig_sweep,+test=reconfig_sweep +seed=93 +verilator+seed+93 +sequences=8))
$(eval $(call hmd_top_run,top-reconfig-sweep-full,top_reconfig_sweep_full,+test=reconfig_sweep +seed=93 +verilator+seed+93))
